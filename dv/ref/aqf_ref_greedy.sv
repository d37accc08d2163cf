// Greedy-policy write amplification at the build geometry, one unit at a time

class aqf_ref_greedy;

  typedef enum int {
    SbFree,
    SbOpen,
    SbClosed,
    SbVictim
  } sb_state_e;

  localparam int StreamHot = 0;
  localparam int StreamCold = 1;
  localparam int StreamGc = 2;
  localparam int StreamCount = 3;

  // Watermarks and thresholds, as programmed in the block
  int reserve;
  int gc_start;
  int gc_stop;
  int cold_length;

  // The block pads a partly filled program once PAD_TIMEOUT cycles pass with
  // no unit placed in it. The model has no time, so we pad the GC stream when
  // GC stops, unless the run sets a timeout that no pause of GC reaches.
  bit pad_gc_on_stop;

  int          superblocks;
  int          data_units;
  int          summary_units;
  int          program_units;

  int          location[];
  int          valid[];
  int          erases[];
  sb_state_e   state[];
  int          contents[][$];
  int          free_list[$];

  int          open_sb[StreamCount];
  int          fill[StreamCount];

  // GC and its pacing, with V, U and G of the last victim taken
  bit          gc_running;
  int          victim;
  int          victim_walk;
  longint      victim_valid;
  longint      victim_units;
  longint      gain;
  longint      balance;

  longint      host_units;
  longint      nand_units;
  longint      gc_units;
  longint      unpaced_units;
  longint      pad_units;
  longint      victims;
  longint      victim_valid_sum;
  longint      stalls;
  int          errors;

  function new(longint unsigned logical_units);
    superblocks = aqf_pkg::Superblocks;
    data_units = aqf_pkg::DataUnitsPerSuperblock;
    summary_units = aqf_pkg::BlocksPerSuperblock * aqf_pkg::UnitsPerPage;
    program_units = aqf_pkg::UnitsPerProgram;
    reserve = aqf_pkg::DefaultReserve;
    gc_start = aqf_pkg::DefaultGcStart;
    gc_stop = aqf_pkg::DefaultGcStop;
    cold_length = aqf_pkg::DefaultColdLength;
    pad_gc_on_stop = 1;
    location = new[logical_units];
    valid = new[superblocks];
    erases = new[superblocks];
    state = new[superblocks];
    contents = new[superblocks];
    format();
  endfunction

  // Every superblock free, in ascending order, as after CMD.FORMAT
  function void format();
    free_list.delete();
    foreach (location[i]) location[i] = -1;
    for (int sb = 0; sb < superblocks; sb++) begin
      valid[sb] = 0;
      state[sb] = SbFree;
      contents[sb].delete();
      free_list.push_back(sb);
    end
    for (int s = 0; s < StreamCount; s++) begin
      open_sb[s] = -1;
      fill[s] = 0;
    end
    gc_running = 0;
    victim = -1;
    victim_walk = 0;
    victim_valid = 0;
    victim_units = 0;
    gain = 0;
    balance = 0;
  endfunction

  function void error(string message);
    errors++;
    $display("[greedy] ERROR %s, free count %0d", message, free_count());
  endfunction

  function int free_count();
    return free_list.size();
  endfunction

  // Smallest and largest erase count of closed superblocks, as ERASE_SPREAD
  function int erase_spread();
    int low = -1;
    int high = -1;
    for (int sb = 0; sb < superblocks; sb++) begin
      if (state[sb] != SbClosed) continue;
      if (low < 0 || erases[sb] < low) low = erases[sb];
      if (erases[sb] > high) high = erases[sb];
    end
    return high - low;
  endfunction

  function void close_sb(int stream);
    nand_units += summary_units;
    state[open_sb[stream]] = SbClosed;
    open_sb[stream] = -1;
  endfunction

  // One unit into a stream, an LPN or a pad (-1). A stream takes its next
  // superblock with the first unit that needs it.
  function void place(int stream, int lpn);
    int sb;
    if (open_sb[stream] < 0) begin
      if (free_count() == 0) begin
        error($sformatf("stream %0d needs a superblock and none is free", stream));
        return;
      end
      sb = free_list.pop_front();
      state[sb] = SbOpen;
      contents[sb].delete();
      open_sb[stream] = sb;
      fill[stream] = 0;
    end
    sb = open_sb[stream];
    fill[stream]++;
    nand_units++;
    contents[sb].push_back(lpn);
    if (lpn >= 0) begin
      if (location[lpn] >= 0) valid[location[lpn]]--;
      location[lpn] = sb;
      valid[sb]++;
    end
    if (fill[stream] == data_units) close_sb(stream);
  endfunction

  function void pad_stream(int stream);
    if (open_sb[stream] < 0) return;
    while (open_sb[stream] >= 0 && fill[stream] % program_units != 0) begin
      place(stream, -1);
      pad_units++;
    end
  endfunction

  // Fewest valid units, then the lowest erase count, then the lowest number
  function int pick_victim();
    int best = -1;
    for (int sb = 0; sb < superblocks; sb++) begin
      if (state[sb] != SbClosed) continue;
      if (best < 0 || valid[sb] < valid[best] ||
          (valid[sb] == valid[best] && erases[sb] < erases[best]))
        best = sb;
    end
    return best;
  endfunction

  // Latches V, U and G, and brings a balance carried over from the last
  // victim within [-V, 64 G] of this one
  function bit take_victim();
    int sb = pick_victim();
    if (sb < 0) return 0;
    victim = sb;
    state[sb] = SbVictim;
    victim_walk = 0;
    victim_valid = valid[sb];
    victim_units = data_units;
    gain = aqf_ref_pkg::aqf_ref_model::credit_gain(int'(victim_valid), int'(victim_units));
    if (balance < -victim_valid) balance = -victim_valid;
    if (balance > 64 * gain) balance = 64 * gain;
    victims++;
    victim_valid_sum += victim_valid;
    return 1;
  endfunction

  // A victim is free as soon as its last live unit is placed elsewhere,
  // before its erase
  function void collect();
    contents[victim].delete();
    erases[victim]++;
    state[victim] = SbFree;
    free_list.push_back(victim);
    victim = -1;
  endfunction

  // Relocates the next live unit of the victim. While GC runs the balance
  // counts it, paced or not, and never rises above 64 G.
  function void relocate();
    int lpn;
    while (victim_walk < contents[victim].size() &&
           !(contents[victim][victim_walk] >= 0 &&
             location[contents[victim][victim_walk]] == victim))
      victim_walk++;
    if (victim_walk >= contents[victim].size()) begin
      error($sformatf("victim %0d has valid count %0d and no live unit left", victim,
                      valid[victim]));
      valid[victim] = 0;
      return;
    end
    lpn = contents[victim][victim_walk];
    victim_walk++;
    place(StreamGc, lpn);
    gc_units++;
    if (gc_running) begin
      balance += gain;
      if (balance > 64 * gain) balance = 64 * gain;
    end
  endfunction

  // Watermarks, collection and the next victim after every change. GC stops
  // above GC_STOP once it has finished the victim in hand, unpaced.
  function void settle();
    forever begin
      if (victim >= 0 && valid[victim] == 0) begin
        collect();
        continue;
      end
      if (!gc_running && free_count() < gc_start) begin
        gc_running = 1;
        continue;
      end
      if (gc_running && free_count() > gc_stop) begin
        gc_running = 0;
        balance = 0;
        while (victim >= 0 && valid[victim] > 0 && errors == 0) begin
          relocate();
          unpaced_units++;
        end
        if (victim >= 0) collect();
        if (pad_gc_on_stop) pad_stream(StreamGc);
        continue;
      end
      if (gc_running && victim < 0 && take_victim()) continue;
      break;
    end
  endfunction

  // One host write unit. Below GC_START a GC unit goes first while the
  // balance is negative, and the reserve holds the host stream back until
  // GC has freed a superblock.
  function void host_unit(int lpn, int stream);
    bit waited = 0;
    bit held_by_reserve;
    bit paced;
    settle();
    forever begin
      held_by_reserve = open_sb[stream] < 0 && free_count() <= reserve;
      paced = gc_running && free_count() < gc_start && balance < 0;
      if (!held_by_reserve && !(paced && victim >= 0)) break;
      if (victim < 0 || errors > 0) begin
        error("host unit held with no victim to collect");
        return;
      end
      relocate();
      if (held_by_reserve && !paced) unpaced_units++;
      waited = 1;
      settle();
    end
    if (waited) stalls++;

    place(stream, lpn);
    host_units++;
    if (gc_running && free_count() < gc_start) balance -= victim_valid;
    settle();
  endfunction

  function void write(int lpn, int length);
    int stream = length >= cold_length ? StreamCold : StreamHot;
    for (int i = 0; i < length; i++) host_unit(lpn + i, stream);
  endfunction

  function void trim(int lpn, int length);
    for (int i = 0; i < length; i++) begin
      if (location[lpn+i] >= 0) valid[location[lpn+i]]--;
      location[lpn+i] = -1;
    end
    settle();
  endfunction

  function real write_amplification(longint host_from, longint nand_from);
    if (host_units == host_from) return 0.0;
    return real'(nand_units - nand_from) / real'(host_units - host_from);
  endfunction

endclass
