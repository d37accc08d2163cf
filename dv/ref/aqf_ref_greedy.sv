// Greedy-policy write amplification at the build geometry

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

  // Relocations per host unit while GC runs unpaced (free count at or
  // above the start watermark). The block does not fix this ratio, so we
  // print the result for more than one value.
  real unpaced_gc_per_host;

  // The block pads a program only once PAD_TIMEOUT cycles pass with no unit
  // placed in it. We take that to happen to the GC stream whenever GC stops,
  // unless the run sets a timeout long enough to rule it out.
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

  bit          gc_running;
  int          victim;
  int          victim_walk;
  longint      victim_v;
  longint      victim_u;
  longint      balance;
  real         gc_debt;

  longint      host_units;
  longint      nand_units;
  longint      gc_units;
  longint      pad_units;
  longint      victims;
  longint      stalls;

  function new(longint unsigned logical_units);
    superblocks = aqf_pkg::Superblocks;
    data_units = aqf_pkg::DataUnitsPerSuperblock;
    summary_units = aqf_pkg::BlocksPerSuperblock * aqf_pkg::UnitsPerPage;
    program_units = aqf_pkg::UnitsPerProgram;
    reserve = aqf_pkg::DefaultReserve;
    gc_start = aqf_pkg::DefaultGcStart;
    gc_stop = aqf_pkg::DefaultGcStop;
    cold_length = aqf_pkg::DefaultColdLength;
    unpaced_gc_per_host = 1.0;
    pad_gc_on_stop = 1;
    location = new[logical_units];
    foreach (location[i]) location[i] = -1;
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
    victim_v = 0;
    victim_u = 0;
    balance = 0;
    gc_debt = 0.0;
  endfunction

  function int free_count();
    return free_list.size();
  endfunction

  function void update_watermarks();
    if (free_count() < gc_start) gc_running = 1;
    else if (free_count() > gc_stop) gc_running = 0;
  endfunction

  // Pacing holds between two victims too, where a host unit costs the V of
  // the earlier one, as GC_VICTIM_VALID still holds it
  function bit paced();
    return gc_running && free_count() < gc_start;
  endfunction

  // A stream can place when its superblock has room or it can get one
  function bit can_place(int stream);
    if (open_sb[stream] >= 0 && fill[stream] < data_units) return 1;
    if (stream == StreamGc) return free_count() > 0;
    return free_count() > reserve;
  endfunction

  function void close_sb(int stream);
    int sb = open_sb[stream];
    nand_units += summary_units;
    state[sb] = SbClosed;
    open_sb[stream] = -1;
  endfunction

  // One unit into a stream, an LPN or a pad (-1)
  function void place(int stream, int lpn);
    int sb;
    if (open_sb[stream] < 0 || fill[stream] >= data_units) begin
      if (open_sb[stream] >= 0) close_sb(stream);
      sb = free_list.pop_front();
      state[sb] = SbOpen;
      contents[sb].delete();
      open_sb[stream] = sb;
      fill[stream] = 0;
      update_watermarks();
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

  // Pads the open program of a stream, as the pad timer does when a stream idles
  function void pad_stream(int stream);
    if (open_sb[stream] < 0) return;
    while (fill[stream] % program_units != 0) begin
      place(stream, -1);
      pad_units++;
    end
  endfunction

  // Least valid closed superblock, then the lowest erase count, then the lowest number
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

  function void start_victim();
    victim = pick_victim();
    if (victim < 0) return;
    state[victim] = SbVictim;
    victim_walk = 0;
    victim_v = valid[victim];
    victim_u = data_units;
    if (balance < -victim_v) balance = -victim_v;
    victims++;
  endfunction

  function void finish_victim();
    contents[victim].delete();
    erases[victim]++;
    state[victim] = SbFree;
    free_list.push_back(victim);
    victim = -1;
    balance = 0;
    update_watermarks();
    if (!gc_running && pad_gc_on_stop) pad_stream(StreamGc);
  endfunction

  // Walks victim entries up to and including the next live one, and relocates it.
  // Returns 0 when GC has nothing to do, 1 for a unit placed and 2 for a
  // victim collected with no unit left to place.
  function int gc_step();
    if (!gc_running && victim < 0) return 0;
    if (victim < 0) start_victim();
    if (victim < 0) return 0;
    while (victim_walk < contents[victim].size()) begin
      int lpn = contents[victim][victim_walk];
      if (lpn >= 0 && location[lpn] == victim) begin
        if (!can_place(StreamGc)) return 0;
        victim_walk++;
        place(StreamGc, lpn);
        gc_units++;
        if (paced()) balance += aqf_ref_pkg::aqf_ref_model::credit_gain(victim_v, victim_u);
        if (victim_walk == contents[victim].size()) finish_victim();
        return 1;
      end
      victim_walk++;
    end
    finish_victim();
    return 2;
  endfunction

  // One host write unit, with GC run ahead of it as the pacing requires
  function void host_unit(int lpn, int stream);
    int guard = 0;
    update_watermarks();
    if (!paced()) balance = 0;

    // GC takes its next victim without waiting for host units
    if (gc_running && victim < 0) start_victim();

    // Unpaced GC keeps its own rate beside the host, counted in units placed
    if ((gc_running || victim >= 0) && !paced()) begin
      gc_debt += unpaced_gc_per_host;
      while (gc_debt >= 1.0 && !paced()) begin
        int step = gc_step();
        if (step == 0) begin
          gc_debt = 0.0;
          break;
        end
        if (step == 1) gc_debt -= 1.0;
      end
    end

    while ((paced() && balance < 0) || !can_place(stream)) begin
      stalls++;
      if (gc_step() == 0) begin
        if (guard++ > 4) begin
          $display("[greedy] ERROR host unit cannot be placed, free %0d", free_count());
          return;
        end
      end
    end

    place(stream, lpn);
    host_units++;
    if (paced()) balance -= victim_v;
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
  endfunction

  function real write_amplification(longint host_from, longint nand_from);
    if (host_units == host_from) return 0.0;
    return real'(nand_units - nand_from) / real'(host_units - host_from);
  endfunction

endclass
