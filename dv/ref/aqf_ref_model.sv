// Host-side reference model of Aqueduct-FTL

class aqf_ref_model;

  typedef enum int {
    UnitUnmapped,
    UnitData,
    UnitLost,
    UnitUnreadable,
    UnitUndefined
  } unit_kind_e;

  // Completion status codes. The status field is wider than the enum of
  // older builds, so codes are kept as integers.
  localparam int StatusOk = 0;
  localparam int StatusUnmapped = 1;
  localparam int StatusUncorrectable = 2;
  localparam int StatusAborted = 3;
  localparam int StatusInternal = 4;
  localparam int StatusReadable = -1;

  localparam int StreamHot = 0;
  localparam int StreamCold = 1;

  typedef struct {
    unit_kind_e      kind;
    longint unsigned token;
    longint unsigned seq;
  } lpn_state_t;

  typedef struct {
    aqf_pkg::host_cmd_t cmd;
    longint             order;
    longint             accept_cycle;
    bit                 aborted;
    bit                 completed;
    longint             complete_cycle;
    longint             first_seq;
    longint unsigned    tokens[$];
    lpn_state_t         expected[$];
    bit                 delivered[$];
    int                 expected_status;
    aqf_pkg::host_lpn_t expected_lpn;
    longint             older[$];
  } command_t;

  // Limits and state
  longint unsigned logical_units;
  longint unsigned seq_next;
  lpn_state_t      lpns[longint unsigned];
  longint          last_change[longint unsigned];
  command_t        commands[longint];
  longint          in_flight[int];
  longint          next_order;
  longint unsigned pending_tokens[int][$];

  // Map lines whose DRAM reads fail for good, by line (LPN / 8). A command
  // that needs one of their entries completes with internal error.
  bit              failed_lines[longint unsigned];

  // Results
  int    errors;
  string failures[$];
  int    max_failures_printed;
  string name;

  // Counters
  longint accepted;
  longint completed_count;
  longint aborted_count;
  longint dropped_by_reset;
  longint deliveries;
  longint flash_deliveries;
  longint copy_deliveries;
  longint zero_deliveries;
  longint status_count[5];
  longint write_units;
  longint max_in_flight;

  // Host write units by stream, accepted and completed. A write of
  // cold_length units or more goes to the cold stream.
  int     cold_length;
  longint stream_units[2];
  longint completed_write_units;
  longint completed_stream_units[2];

  function new(string name = "ref", longint unsigned logical_units = aqf_pkg::LogicalUnits);
    this.name = name;
    this.logical_units = logical_units;
    cold_length = 8;
    max_failures_printed = 50;
    errors = 0;
    clear_counters();
    hard_reset();
  endfunction

  function void clear_counters();
    accepted = 0;
    completed_count = 0;
    aborted_count = 0;
    dropped_by_reset = 0;
    deliveries = 0;
    flash_deliveries = 0;
    copy_deliveries = 0;
    zero_deliveries = 0;
    write_units = 0;
    max_in_flight = 0;
    completed_write_units = 0;
    foreach (status_count[i]) status_count[i] = 0;
    foreach (stream_units[i]) begin
      stream_units[i] = 0;
      completed_stream_units[i] = 0;
    end
  endfunction

  // Failures are kept for the testbench to collect, and printed as they come
  function void fail(string msg);
    errors++;
    failures.push_back(msg);
    if (errors <= max_failures_printed) $display("[%s] ERROR %s", name, msg);
  endfunction

  // Reset and firmware actions

  // A reset of the block drops every command in flight without a
  // completion and loads the sequence counter with its reset value.
  function void reset();
    dropped_by_reset += in_flight.num();
    foreach (in_flight[tag]) commands.delete(in_flight[tag]);
    in_flight.delete();
    pending_tokens.delete();
    seq_next = 1;
  endfunction

  function void hard_reset();
    reset();
    lpns.delete();
    last_change.delete();
    commands.delete();
    failed_lines.delete();
    next_order = 0;
  endfunction

  // Format leaves every LPN unmapped. Firmware fills the map region first.
  function void format();
    if (in_flight.num() != 0)
      fail($sformatf("format with %0d commands in flight", in_flight.num()));
    lpns.delete();
  endfunction

  function void set_cold_length(int value);
    cold_length = value;
  endfunction

  function int stream_of(int length);
    return (length >= cold_length) ? StreamCold : StreamHot;
  endfunction

  function void set_seq_next(longint unsigned value);
    seq_next = value & ((64'd1 << aqf_pkg::SeqWidth) - 1);
  endfunction

  // A map entry rebuilt by firmware from the spares on NAND
  function void load_data(longint unsigned lpn, longint unsigned token, longint unsigned seq);
    lpn_state_t state;
    state.kind = UnitData;
    state.token = token;
    state.seq = seq;
    lpns[lpn] = state;
  endfunction

  // Mark an LPN lost, as firmware does through MAP_CTRL
  function void set_lost(longint unsigned lpn);
    lpn_state_t state;
    state.kind = UnitLost;
    state.token = 0;
    state.seq = 0;
    lpns[lpn] = state;
  endfunction

  // The NAND copy of this LPN's current data was made uncorrectable. It
  // holds until the next write or trim of the LPN.
  function void set_unreadable(longint unsigned lpn);
    if (!lpns.exists(lpn) || lpns[lpn].kind != UnitData) begin
      fail($sformatf("set_unreadable on LPN 0x%0h that holds no data", lpn));
      return;
    end
    lpns[lpn].kind = UnitUnreadable;
  endfunction

  // Every request for the map line of this LPN fails from now on
  function void set_failed_line(longint unsigned lpn);
    failed_lines[lpn / aqf_pkg::MapLineEntries] = 1'b1;
  endfunction

  // Lowest LPN of the range whose map line has failed, or -1
  function longint failed_lpn_in(aqf_pkg::host_cmd_t cmd);
    for (int i = 0; i < int'(cmd.length); i++)
      if (failed_lines.exists((longint'(cmd.lpn) + i) / aqf_pkg::MapLineEntries))
        return longint'(cmd.lpn) + i;
    return -1;
  endfunction

  static function string status_text(int status);
    case (status)
      StatusOk: return "ok";
      StatusUnmapped: return "unmapped";
      StatusUncorrectable: return "uncorrectable";
      StatusAborted: return "aborted";
      StatusInternal: return "internal error";
      StatusReadable: return "ok or unmapped";
      default: return $sformatf("status %0d", status);
    endcase
  endfunction

  // Tokens of the next write with this tag, one per unit
  function void note_write_tokens(int tag, longint unsigned tokens[$]);
    pending_tokens[tag] = tokens;
  endfunction

  // Queries

  function lpn_state_t lpn_state(longint unsigned lpn);
    lpn_state_t state;
    if (lpns.exists(lpn)) return lpns[lpn];
    state.kind = UnitUnmapped;
    state.token = 0;
    state.seq = 0;
    return state;
  endfunction

  function bit is_aborted(aqf_pkg::host_cmd_t cmd);
    longint unsigned last;
    if (cmd.length == 0 || cmd.length > aqf_pkg::MaxCommandUnits) return 1'b1;
    last = longint'(cmd.lpn) + longint'(cmd.length) - 1;
    return last >= logical_units;
  endfunction

  // Fields of lpn_state, for callers outside the class
  function unit_kind_e kind_of(longint unsigned lpn);
    return lpn_state(lpn).kind;
  endfunction

  function longint unsigned seq_of(longint unsigned lpn);
    return lpn_state(lpn).seq;
  endfunction

  function longint unsigned token_of(longint unsigned lpn);
    return lpn_state(lpn).token;
  endfunction

  // Order of the last write or trim accepted for an LPN, or -1
  function longint last_change_of(longint unsigned lpn);
    return last_change.exists(lpn) ? last_change[lpn] : -1;
  endfunction

  // A write or trim of this LPN is accepted and not yet completed
  function bit lpn_changing(longint unsigned lpn);
    foreach (in_flight[tag]) begin
      command_t entry = commands[in_flight[tag]];
      if (entry.aborted) continue;
      if (entry.cmd.op != aqf_pkg::HostWrite && entry.cmd.op != aqf_pkg::HostTrim) continue;
      if (lpn >= longint'(entry.cmd.lpn) && lpn < longint'(entry.cmd.lpn) + entry.cmd.length)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function int outstanding();
    return in_flight.num();
  endfunction

  function bit tag_busy(int tag);
    return in_flight.exists(tag);
  endfunction

  // Commands conflict when their ranges overlap and one is not a read
  function bit conflicts(aqf_pkg::host_cmd_t a, aqf_pkg::host_cmd_t b);
    longint unsigned a_last, b_last;
    if (a.op == aqf_pkg::HostRead && b.op == aqf_pkg::HostRead) return 1'b0;
    a_last = longint'(a.lpn) + longint'(a.length) - 1;
    b_last = longint'(b.lpn) + longint'(b.length) - 1;
    return longint'(a.lpn) <= b_last && longint'(b.lpn) <= a_last;
  endfunction

  // Host port events

  function void on_accept(aqf_pkg::host_cmd_t cmd, longint cycle);
    command_t entry;
    int tag = int'(cmd.tag);

    accepted++;
    if (in_flight.exists(tag)) begin
      fail($sformatf("cycle %0d: tag %0d accepted while in flight", cycle, tag));
      commands.delete(in_flight[tag]);
      in_flight.delete(tag);
    end

    entry.cmd = cmd;
    entry.order = next_order++;
    entry.accept_cycle = cycle;
    entry.aborted = is_aborted(cmd);
    entry.completed = 1'b0;
    entry.complete_cycle = -1;
    entry.first_seq = -1;
    entry.expected_lpn = cmd.lpn;
    entry.expected_status = StatusOk;

    if (entry.aborted) begin
      aborted_count++;
      entry.expected_status = StatusAborted;
      if (pending_tokens.exists(tag)) pending_tokens.delete(tag);
    end else begin
      // Older conflicting commands still in flight
      foreach (in_flight[t]) begin
        command_t older = commands[in_flight[t]];
        if (!older.aborted && conflicts(older.cmd, cmd)) entry.older.push_back(older.order);
      end

      case (cmd.op)
        aqf_pkg::HostRead: predict_read(entry);
        aqf_pkg::HostWrite: apply_write(entry, cycle);
        aqf_pkg::HostTrim: apply_trim(entry);
        default: ;
      endcase

      // A map line that cannot be read ends the command with internal
      // error. What a write or trim of it did to its other LPNs is not
      // defined.
      if (cmd.op != aqf_pkg::HostFlush && failed_lpn_in(cmd) >= 0) begin
        entry.expected_status = StatusInternal;
        entry.expected_lpn = aqf_pkg::host_lpn_t'(failed_lpn_in(cmd));
        if (cmd.op != aqf_pkg::HostRead)
          for (int i = 0; i < int'(cmd.length); i++) begin
            lpn_state_t state;
            state.kind = UnitUndefined;
            state.token = 0;
            state.seq = 0;
            lpns[longint'(cmd.lpn) + i] = state;
          end
      end
    end

    commands[entry.order] = entry;
    in_flight[tag] = entry.order;
    if (in_flight.num() > max_in_flight) max_in_flight = in_flight.num();
  endfunction

  // Each read unit sees the newest write or trim accepted before it,
  // because every such command conflicts and completes first.
  function void predict_read(ref command_t entry);
    bit found_bad = 1'b0;
    bit found_unmapped = 1'b0;
    bit found_undefined = 1'b0;
    aqf_pkg::host_lpn_t bad_lpn, unmapped_lpn;

    for (int i = 0; i < int'(entry.cmd.length); i++) begin
      longint unsigned lpn = longint'(entry.cmd.lpn) + i;
      lpn_state_t state = lpn_state(lpn);
      entry.expected.push_back(state);
      entry.delivered.push_back(1'b0);
      if ((state.kind == UnitLost || state.kind == UnitUnreadable) && !found_bad) begin
        found_bad = 1'b1;
        bad_lpn = aqf_pkg::host_lpn_t'(lpn);
      end
      if (state.kind == UnitUndefined) found_undefined = 1'b1;
      if (state.kind == UnitUnmapped && !found_unmapped) begin
        found_unmapped = 1'b1;
        unmapped_lpn = aqf_pkg::host_lpn_t'(lpn);
      end
    end

    if (found_bad) begin
      entry.expected_status = StatusUncorrectable;
      entry.expected_lpn = bad_lpn;
    end else if (found_undefined) begin
      entry.expected_status = StatusReadable;
    end else if (found_unmapped) begin
      entry.expected_status = StatusUnmapped;
      entry.expected_lpn = unmapped_lpn;
    end
  endfunction

  function void apply_write(ref command_t entry, input longint cycle);
    int tag = int'(entry.cmd.tag);
    longint unsigned tokens[$];

    if (pending_tokens.exists(tag)) begin
      tokens = pending_tokens[tag];
      pending_tokens.delete(tag);
    end
    if (tokens.size() != int'(entry.cmd.length)) begin
      fail($sformatf("cycle %0d: write tag %0d has %0d tokens for %0d units", cycle, tag,
                     tokens.size(), entry.cmd.length));
      while (tokens.size() < int'(entry.cmd.length)) tokens.push_back(64'hDEAD_0000_0000_0000);
    end

    entry.first_seq = seq_next;
    for (int i = 0; i < int'(entry.cmd.length); i++) begin
      lpn_state_t state;
      state.kind = UnitData;
      state.token = tokens[i];
      state.seq = seq_next;
      lpns[longint'(entry.cmd.lpn) + i] = state;
      last_change[longint'(entry.cmd.lpn) + i] = entry.order;
      entry.tokens.push_back(tokens[i]);
      seq_next = (seq_next + 1) & ((64'd1 << aqf_pkg::SeqWidth) - 1);
    end
    write_units += entry.cmd.length;
    stream_units[stream_of(int'(entry.cmd.length))] += entry.cmd.length;
  endfunction

  function void apply_trim(ref command_t entry);
    for (int i = 0; i < int'(entry.cmd.length); i++) begin
      lpns.delete(longint'(entry.cmd.lpn) + i);
      last_change[longint'(entry.cmd.lpn) + i] = entry.order;
    end
  endfunction

  function void on_complete(aqf_pkg::host_cpl_t cpl, longint cycle);
    int tag = int'(cpl.tag);
    command_t entry;
    string what;

    if (!in_flight.exists(tag)) begin
      fail($sformatf("cycle %0d: completion for tag %0d, which is not in flight", cycle, tag));
      return;
    end
    entry = commands[in_flight[tag]];
    what = describe(entry);
    completed_count++;
    status_count[int'(cpl.status)]++;

    // A read over undefined units may see their old or new data, so only
    // its range is checked
    if (entry.expected_status == StatusReadable) begin
      if ((int'(cpl.status) != StatusOk && int'(cpl.status) != StatusUnmapped) ||
          longint'(cpl.lpn) < longint'(entry.cmd.lpn) ||
          longint'(cpl.lpn) >= longint'(entry.cmd.lpn) + entry.cmd.length)
        fail($sformatf("cycle %0d: %s completed %s lpn 0x%0h, expected ok or unmapped", cycle,
                       what, status_text(int'(cpl.status)), cpl.lpn));
    end else if (int'(cpl.status) != entry.expected_status || cpl.lpn != entry.expected_lpn) begin
      fail($sformatf("cycle %0d: %s completed %s lpn 0x%0h, expected %s lpn 0x%0h", cycle, what,
                     status_text(int'(cpl.status)), cpl.lpn, status_text(entry.expected_status),
                     entry.expected_lpn));
    end

    // Readable units must have been delivered before the completion. A
    // command ended by internal error may leave units undelivered.
    if (entry.cmd.op == aqf_pkg::HostRead && !entry.aborted &&
        int'(cpl.status) != StatusInternal)
      foreach (entry.expected[i])
        if (!entry.delivered[i] &&
            (entry.expected[i].kind == UnitData || entry.expected[i].kind == UnitUnmapped))
          fail($sformatf("cycle %0d: %s completed before unit %0d was delivered", cycle, what, i));

    // Conflicting commands complete in acceptance order
    foreach (entry.older[i])
      if (commands.exists(entry.older[i]) && !commands[entry.older[i]].completed)
        fail($sformatf("cycle %0d: %s completed before older conflicting %s", cycle, what,
                       describe(commands[entry.older[i]])));

    if (entry.cmd.op == aqf_pkg::HostWrite && !entry.aborted) begin
      completed_write_units += entry.cmd.length;
      completed_stream_units[stream_of(int'(entry.cmd.length))] += entry.cmd.length;
    end

    entry.completed = 1'b1;
    entry.complete_cycle = cycle;
    commands[entry.order] = entry;
    in_flight.delete(tag);
    retire_completed();
  endfunction

  // Completed commands are kept only while a younger in-flight command
  // names them as older.
  function void retire_completed();
    longint oldest = next_order;
    longint done[$];
    foreach (in_flight[t]) if (in_flight[t] < oldest) oldest = in_flight[t];
    foreach (commands[order]) if (order < oldest && commands[order].completed) done.push_back(order);
    foreach (done[i]) commands.delete(done[i]);
  endfunction

  function void on_read_data(aqf_pkg::host_dest_t dest, longint unsigned token, bit is_zero,
                             bit from_flash, logic [47:0] spare_seq, logic [31:0] spare_lpn,
                             longint cycle);
    int tag = int'(dest.tag);
    int index = int'(dest.index);
    command_t entry;
    lpn_state_t expected;
    longint unsigned lpn;
    string what;

    deliveries++;
    if (is_zero) zero_deliveries++;
    else if (from_flash) flash_deliveries++;
    else copy_deliveries++;

    if (!in_flight.exists(tag)) begin
      fail($sformatf("cycle %0d: read data for tag %0d, which is not in flight", cycle, tag));
      return;
    end
    entry = commands[in_flight[tag]];
    what = describe(entry);
    if (entry.cmd.op != aqf_pkg::HostRead || entry.aborted) begin
      fail($sformatf("cycle %0d: read data for %s", cycle, what));
      return;
    end
    if (index >= int'(entry.cmd.length)) begin
      fail($sformatf("cycle %0d: read data for unit %0d of %s", cycle, index, what));
      return;
    end
    if (entry.delivered[index])
      fail($sformatf("cycle %0d: unit %0d of %s delivered twice", cycle, index, what));
    entry.delivered[index] = 1'b1;
    commands[entry.order] = entry;

    expected = entry.expected[index];
    lpn = longint'(entry.cmd.lpn) + index;
    case (expected.kind)
      UnitUnmapped:
        if (!is_zero)
          fail($sformatf("cycle %0d: %s unit %0d (LPN 0x%0h) got token 0x%0h, expected zeros",
                         cycle, what, index, lpn, token));
      UnitData: begin
        if (is_zero || token != expected.token)
          fail($sformatf("cycle %0d: %s unit %0d (LPN 0x%0h) got %s, expected token 0x%0h",
                         cycle, what, index, lpn,
                         is_zero ? "zeros" : $sformatf("token 0x%0h", token), expected.token));
        else if (from_flash && (spare_seq != expected.seq[47:0] || spare_lpn != lpn[31:0]))
          fail($sformatf("cycle %0d: %s unit %0d spare LPN 0x%0h seq %0d, expected 0x%0h seq %0d",
                         cycle, what, index, spare_lpn, spare_seq, lpn, expected.seq));
      end
      default: ;
    endcase
  endfunction

  // Every command accepted since the last reset has completed
  function void final_check();
    foreach (in_flight[tag])
      fail($sformatf("%s never completed", describe(commands[in_flight[tag]])));
    foreach (pending_tokens[tag])
      fail($sformatf("tokens noted for tag %0d but no write accepted", tag));
  endfunction

  // Register predictions

  // WRITE_AMP is floor(N * 2^16 / H) in 16.16 fixed point. A quotient of
  // 2^32 or more, H = 0 among them, reads all ones with SATURATED set.
  static function logic [32:0] write_amp(longint unsigned nand_units,
                                         longint unsigned host_units);
    longint unsigned whole;
    longint unsigned remainder;
    longint unsigned quotient;
    if (host_units == 0) return {1'b1, 32'hFFFF_FFFF};

    // Split so that N * 2^16 cannot overflow 64 bits
    whole = nand_units / host_units;
    remainder = nand_units % host_units;
    if (whole >= 64'h1_0000) return {1'b1, 32'hFFFF_FFFF};
    quotient = (whole << 16) + ((remainder << 16) / host_units);
    if (quotient > 64'hFFFF_FFFF) return {1'b1, 32'hFFFF_FFFF};
    return {1'b0, 32'(quotient)};
  endfunction

  // Good data units U of a superblock with good_blocks good blocks
  static function int victim_units(int good_blocks);
    return good_blocks * aqf_pkg::UnitsPerPage * (aqf_pkg::PagesPerBlock - 1);
  endfunction

  // Greedy victim: the lowest valid count over closed superblocks, or -1
  // when none is closed. Ties change the superblock, never V.
  static function int greedy_victim_valid(int valid[int], bit closed[int]);
    int best = -1;
    foreach (closed[sb])
      if (closed[sb]) begin
        int count = valid.exists(sb) ? valid[sb] : 0;
        if (best < 0 || count < best) best = count;
      end
    return best;
  endfunction

  // Pacing gain of one GC unit: U - V, but at least U / 64 + 1
  static function longint credit_gain(int valid, int units);
    longint least = longint'(units / 64) + 1;
    return (longint'(units - valid) < least) ? least : longint'(units - valid);
  endfunction

  // Pacing balance of one victim: the gain for each GC unit placed and -V
  // for each host unit placed below the start watermark
  static function longint credit_balance(int valid, int units, longint gc_units,
                                         longint host_units_below_start);
    return credit_gain(valid, units) * gc_units - longint'(valid) * host_units_below_start;
  endfunction

  function string describe(command_t entry);
    return $sformatf("%s tag %0d lpn 0x%0h length %0d (accepted cycle %0d)", entry.cmd.op.name(),
                     entry.cmd.tag, entry.cmd.lpn, entry.cmd.length, entry.accept_cycle);
  endfunction

  function string summary();
    return $sformatf({"accepted %0d completed %0d aborted %0d dropped %0d, deliveries %0d ",
                      "(flash %0d copy %0d zero %0d), write units %0d, statuses ok %0d ",
                      "unmapped %0d uncorrectable %0d aborted %0d internal %0d, max in flight %0d, ",
                     "errors %0d"},
                     accepted, completed_count, aborted_count, dropped_by_reset, deliveries,
                     flash_deliveries, copy_deliveries, zero_deliveries, write_units,
                     status_count[0], status_count[1], status_count[2], status_count[3],
                     status_count[4], max_in_flight, errors);
  endfunction

endclass
