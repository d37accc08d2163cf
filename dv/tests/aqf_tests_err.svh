// NAND error handling tests

typedef aqf_ref_pkg::aqf_ref_model err_model_t;
typedef aqf_tb_pkg::aqf_flash_op err_op_t;

localparam logic [11:0] ErrRegGcLostUnits = 12'h0B0;
localparam logic [11:0] ErrRegLogCount = 12'h100;
localparam logic [11:0] ErrRegLogOverflow = 12'h104;
localparam logic [11:0] ErrRegLogKind = 12'h108;
localparam logic [11:0] ErrRegLogBlock = 12'h10C;
localparam logic [11:0] ErrRegLogLpn = 12'h110;
localparam logic [11:0] ErrRegLogPop = 12'h114;
localparam int unsigned ErrIrqLogged = 3;
localparam int unsigned ErrTableState = 3;
localparam int unsigned ErrTableRetired = 2;
localparam int ErrPollLimit = 2000;

typedef struct {
  int          kind;
  int          die;
  int          planes;
  int          block;
  int          page;
  logic [31:0] lpn;
  longint      cycle;
} err_entry_t;

err_entry_t err_records[$];
aqf_pkg::pua_t err_unreadable_pua[longint unsigned];  // by LPN
bit err_traffic_stop;
int err_traffic_done;
int err_tags[$];
int err_tag_seen[$];

// Completions by tag. A test command is done at the first completion of its
// tag after it was sent, even when background traffic has reused the tag
// since.
class err_cpl_counter extends aqf_tb_pkg::aqf_observer;
  int count[int];
  virtual function void on_complete(aqf_pkg::host_cpl_t cpl, longint cycle);
    if (count.exists(int'(cpl.tag))) count[int'(cpl.tag)]++;
    else count[int'(cpl.tag)] = 1;
  endfunction
  function int of(int tag);
    return count.exists(tag) ? count[tag] : 0;
  endfunction
endclass

err_cpl_counter err_cpls;

// Model prediction under NAND errors
//
// The base model knows lost and unreadable LPNs. This class decides when
// they change: an injected uncorrectable unit makes its LPN unreadable if
// that unit holds the latest copy, and a GC relocation read of such a unit
// that fails turns it lost, because GC then swaps the entry to 0xFFFFFFFE.
class err_prediction;
  err_model_t model;
  int scanned;
  err_op_t waiting[$];
  longint unsigned unreadable_lpns[$];
  longint unsigned lost_lpns[$];
  longint unsigned maybe_lost_lpns[$];
  longint unsigned injected[longint unsigned];
  int gc_read_fails;

  function new(err_model_t model);
    this.model = model;
  endfunction

  // A host read of the LPN that is accepted and not yet completed
  function bit read_in_flight(longint unsigned lpn);
    foreach (model.in_flight[tag]) begin
      err_model_t::command_t entry = model.commands[model.in_flight[tag]];
      longint unsigned first = longint'(entry.cmd.lpn);
      if (entry.cmd.op == aqf_pkg::HostRead && lpn >= first &&
          lpn < first + longint'(entry.cmd.length))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A relocation or scrub read of this unit that has already passed, so a
  // copy of the data has left it
  function bit read_passed(aqf_pkg::pua_t pua);
    foreach (aqf_tb_pkg::flash.log[i]) begin
      err_op_t op = aqf_tb_pkg::flash.log[i];
      if (op.op == aqf_pkg::FlashRead && !op.to_host && op.finished &&
          op.status == aqf_pkg::FlashPass && op.block == int'(pua.superblock) &&
          op.die == int'(pua.die) && op.planes[pua.plane] && op.page == int'(pua.page) &&
          op.unit == int'(pua.unit))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // The last program of the unit's word line passed and was answered
  function bit program_passed(aqf_pkg::pua_t pua);
    int wordline_page = (int'(pua.page) / 3) * 3;
    bit passed = 1'b0;
    foreach (aqf_tb_pkg::flash.log[i]) begin
      err_op_t op = aqf_tb_pkg::flash.log[i];
      if (op.op == aqf_pkg::FlashProgram && op.die == int'(pua.die) &&
          op.block == int'(pua.superblock) && op.page == wordline_page && op.planes[pua.plane])
        passed = op.complete_cycle > 0 && op.status == aqf_pkg::FlashPass;
    end
    return passed;
  endfunction

  // Makes the unit at pua uncorrectable when it holds the latest, passed
  // copy of its LPN and no read of that LPN is in flight. Returns the LPN.
  function bit make_unreadable(aqf_pkg::pua_t pua, output longint unsigned lpn,
                               output string why);
    bit programmed;
    longint token;
    logic [31:0] spare_lpn;
    logic [47:0] spare_seq;
    err_model_t::lpn_state_t state;

    lpn = 0;
    why = "";
    void'(aqf_tb_pkg::flash.get_pua(pua, programmed, token, spare_lpn, spare_seq));
    if (!programmed || longint'(spare_lpn) >= longint'(aqf_pkg::LogicalUnits)) begin
      why = "unit not programmed";
      return 1'b0;
    end
    lpn = longint'(spare_lpn);
    state = model.lpn_state(lpn);
    if (state.kind != err_model_t::UnitData || state.seq != spare_seq ||
        state.token != longint'(token)) begin
      why = $sformatf("unit holds seq %0d token 0x%0h, model %s seq %0d token 0x%0h", spare_seq,
                      token, state.kind.name(), state.seq, state.token);
      return 1'b0;
    end
    if (!program_passed(pua)) why = "program not answered";
    else if (read_in_flight(lpn)) why = "host read in flight";
    else if (read_passed(pua)) why = "relocation read already passed";
    if (why != "") return 1'b0;
    aqf_tb_pkg::flash.inject_uncorrectable(int'(pua.die), int'(pua.plane), int'(pua.superblock),
                                           int'(pua.page), int'(pua.unit));
    model.set_unreadable(lpn);
    unreadable_lpns.push_back(lpn);
    injected[lpn] = longint'(spare_seq);
    return 1'b1;
  endfunction

  // Called every cycle: failed reads of data units into handles
  function void scan();
    while (scanned < aqf_tb_pkg::flash.log.size()) begin
      err_op_t op = aqf_tb_pkg::flash.log[scanned];
      scanned++;
      if (op.op == aqf_pkg::FlashRead && !op.to_host && op.page < aqf_pkg::SummaryPage)
        waiting.push_back(op);
    end
    for (int i = waiting.size() - 1; i >= 0; i--) begin
      if (!waiting[i].finished) continue;
      if (waiting[i].status == aqf_pkg::FlashUncorrectable) gc_read_failed(waiting[i]);
      waiting.delete(i);
    end
  endfunction

  function void gc_read_failed(err_op_t op);
    bit programmed;
    longint token;
    logic [31:0] spare_lpn;
    logic [47:0] spare_seq;
    int plane = $clog2(op.planes);
    err_model_t::lpn_state_t state;

    gc_read_fails++;
    void'(aqf_tb_pkg::flash.get_unit(op.die, plane, op.block, op.page, op.unit, programmed,
                                     token, spare_lpn, spare_seq));
    if (!programmed || longint'(spare_lpn) >= longint'(aqf_pkg::LogicalUnits)) return;
    state = model.lpn_state(longint'(spare_lpn));
    if (state.kind == err_model_t::UnitUnreadable && state.seq == spare_seq) begin
      model.set_lost(longint'(spare_lpn));
      lost_lpns.push_back(longint'(spare_lpn));
    end else if (injected.exists(longint'(spare_lpn)) &&
                 injected[longint'(spare_lpn)] == spare_seq &&
                 update_in_flight(longint'(spare_lpn))) begin
      // The model applied a newer write or trim at its acceptance, but the
      // block may not have updated the map yet. GC's swap to lost then still
      // finds the victim PUA and counts, and the host command overwrites the
      // lost entry later. Both outcomes are allowed.
      maybe_lost_lpns.push_back(longint'(spare_lpn));
    end else begin
      $display("GC read of LPN 0x%0h seq %0d failed at cycle %0d, not counted as lost: model %s seq %0d",
               spare_lpn, spare_seq, op.complete_cycle, state.kind.name(), state.seq);
    end
  endfunction

  // A write or trim of the LPN that is accepted and not yet completed
  function bit update_in_flight(longint unsigned lpn);
    foreach (model.in_flight[tag]) begin
      err_model_t::command_t entry = model.commands[model.in_flight[tag]];
      longint unsigned first = longint'(entry.cmd.lpn);
      if ((entry.cmd.op == aqf_pkg::HostWrite || entry.cmd.op == aqf_pkg::HostTrim) &&
          !entry.aborted && lpn >= first && lpn < first + longint'(entry.cmd.length))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // GC_LOST_UNITS must lie between the sure and the possible lost units
  function bit lost_count_ok(int unsigned count);
    return count >= lost_lpns.size() && count <= lost_lpns.size() + maybe_lost_lpns.size();
  endfunction
endclass

err_prediction err_predict;

// Set-up and common checks

task automatic err_start();
  ref_start("small");
  err_predict = new(ref_model);
  err_records.delete();
  err_unreadable_pua.delete();
  err_tags.delete();
  err_tag_seen.delete();
  err_cpls = new();
  add_observer(err_cpls);
  fork
    forever begin
      @(posedge clk);
      err_predict.scan();
    end
  join_none
  ref_bring_up(1'b0);
  apb.apb_write(aqf_tb_pkg::RegIrqMask, 32'd1 << ErrIrqLogged);
endtask

task automatic err_reg_read(logic [11:0] addr, output int unsigned value);
  logic [31:0] data;
  apb_read_value(addr, data);
  value = data;
endtask

// Error log records into err_records, oldest first
task automatic err_read_log();
  int unsigned count;
  err_reg_read(ErrRegLogCount, count);
  if (count > 16) error($sformatf("ERRLOG_COUNT reads %0d, above 16", count));
  repeat (count) begin
    logic [31:0] kind;
    logic [31:0] block;
    err_entry_t entry;
    apb_read_value(ErrRegLogKind, kind);
    apb_read_value(ErrRegLogBlock, block);
    apb_read_value(ErrRegLogLpn, entry.lpn);
    apb.apb_write(ErrRegLogPop, 32'd1);
    entry.kind = int'(kind[2:0]);
    entry.die = int'(kind[15:8]);
    entry.planes = int'(kind[23:16]);
    entry.block = int'(block[15:0]);
    entry.page = int'(block[31:16]);
    entry.cycle = cycle;
    err_records.push_back(entry);
    $display("errlog: kind %0d die %0d planes %b superblock %0d page %0d lpn 0x%0h",
             entry.kind, entry.die, entry.planes[aqf_pkg::Planes-1:0], entry.block, entry.page,
             entry.lpn);
  end
endtask

function automatic int err_count_kind(int kind);
  int count = 0;
  foreach (err_records[i]) if (err_records[i].kind == kind) count++;
  return count;
endfunction

// Polls the log until a record of that kind and superblock shows up
task automatic err_wait_record(int kind, int block, int polls, output int index);
  index = -1;
  for (int n = 0; n < polls && index < 0; n++) begin
    err_read_log();
    foreach (err_records[i])
      if (err_records[i].kind == kind && (block < 0 || err_records[i].block == block)) index = i;
    if (index < 0) wait_cycles(200);
  end
endtask

task automatic err_table_read(int kind, int index, output logic [31:0] data);
  logic [31:0] value;
  int polls = 0;
  apb.apb_write(aqf_tb_pkg::RegTblIndex, index);
  apb.apb_write(aqf_tb_pkg::RegTblCtrl, 32'h8000_0000 | 32'(kind));
  do begin
    apb_read_value(aqf_tb_pkg::RegTblCtrl, value);
    polls++;
  end while (value[31] && polls < ErrPollLimit);
  if (value[31]) error($sformatf("TBL_CTRL.GO stuck for table %0d index %0d", kind, index));
  apb_read_value(aqf_tb_pkg::RegTblData, data);
endtask

task automatic err_retired(int superblock, output aqf_pkg::block_mask_t mask);
  logic [31:0] data;
  err_table_read(ErrTableRetired, superblock, data);
  mask = aqf_pkg::block_mask_t'(data);
endtask

task automatic err_state(int superblock, output aqf_pkg::sb_state_e state);
  logic [31:0] data;
  err_table_read(ErrTableState, superblock, data);
  state = aqf_pkg::sb_state_e'(data[2:0]);
endtask

// Current map entry through MAP_CTRL, a read access
task automatic err_map_read(longint unsigned lpn, output aqf_pkg::map_entry_t entry);
  logic [31:0] value;
  int polls = 0;
  apb.apb_write(aqf_tb_pkg::RegMapLpn, 32'(lpn));
  apb.apb_write(aqf_tb_pkg::RegMapCtrl, 32'h8000_0000);
  do begin
    apb_read_value(aqf_tb_pkg::RegMapCtrl, value);
    polls++;
  end while (value[31] && polls < ErrPollLimit);
  if (value[31]) error($sformatf("MAP_CTRL.GO stuck for LPN 0x%0h", lpn));
  apb_read_value(aqf_tb_pkg::RegMapData, entry);
endtask

task automatic err_wait_retired(int superblock, aqf_pkg::block_mask_t bits, int polls);
  aqf_pkg::block_mask_t mask;
  for (int n = 0; n < polls; n++) begin
    err_retired(superblock, mask);
    if ((mask & bits) == bits) break;
    wait_cycles(500);
  end
  if ((mask & bits) != bits)
    error($sformatf("superblock %0d retired bitmap %b, expected bits %b set", superblock, mask,
                    bits));
  else
    $display("superblock %0d retired bitmap %b at cycle %0d", superblock, mask, cycle);
endtask

// The interrupt follows IRQ_STATUS bit 3 under the mask, and W1C clears it
task automatic err_check_irq();
  int unsigned status;
  err_reg_read(aqf_tb_pkg::RegIrqStatus, status);
  if (!status[ErrIrqLogged]) error($sformatf("IRQ_STATUS 0x%0h without the error logged bit", status));
  if (irq !== 1'b1) error("irq_o low with the error logged bit set and unmasked");
  apb.apb_write(aqf_tb_pkg::RegIrqStatus, 32'd1 << ErrIrqLogged);
  wait_cycles(2);
  err_reg_read(aqf_tb_pkg::RegIrqStatus, status);
  if (status[ErrIrqLogged]) $display("IRQ_STATUS error bit set again after W1C (new record)");
  else if (irq !== 1'b0) error("irq_o still high after the error logged bit was cleared");
endtask

// Programs on one die and word line, failed on those planes when the
// program first shows up. The injection is made while the program runs,
// because the NAND model decides a program's status when it ends.
task automatic err_arm_program_fail(int die, int page, aqf_pkg::plane_mask_t planes,
                                    output err_op_t hit);
  int scanned = aqf_tb_pkg::flash.log.size();
  hit = null;
  while (hit == null) begin
    @(posedge clk);
    while (scanned < aqf_tb_pkg::flash.log.size() && hit == null) begin
      err_op_t op = aqf_tb_pkg::flash.log[scanned];
      scanned++;
      if (op.op == aqf_pkg::FlashProgram && op.die == die && op.page == page && !op.finished &&
          (op.planes & planes) != '0) begin
        aqf_tb_pkg::flash.inject_program_fail(die, op.block, page, planes & op.planes);
        hit = op;
      end
    end
  end
  $display("program fail armed on die %0d superblock %0d page %0d planes %b at cycle %0d", die,
           hit.block, page, planes & hit.planes, cycle);
endtask

task automatic err_wait_complete(err_op_t op);
  while (op.complete_cycle == 0) @(posedge clk);
endtask

// Data units of a program on the given planes
function automatic void err_units_on_planes(err_op_t op, aqf_pkg::plane_mask_t planes,
                                            ref aqf_pkg::flash_unit_t units[$]);
  units.delete();
  foreach (op.beats[beat]) begin
    int page_offset;
    int plane;
    int unit;
    aqf_tb_pkg::program_unit_place(op.planes, beat, page_offset, plane, unit);
    if (planes[plane] && op.beats[beat].lpn != aqf_pkg::PadLpn) units.push_back(op.beats[beat]);
  end
endfunction

// LPNs whose latest copy is programmed in the superblock
function automatic void err_live_in(int superblock, ref longint unsigned lpns[$]);
  lpns.delete();
  for (int die = 0; die < aqf_pkg::Dies; die++)
    for (int plane = 0; plane < aqf_pkg::Planes; plane++)
      for (int page = 0; page < aqf_pkg::SummaryPage; page++)
        for (int unit = 0; unit < aqf_pkg::UnitsPerPage; unit++) begin
          bit programmed;
          longint token;
          logic [31:0] lpn;
          logic [47:0] seq;
          err_model_t::lpn_state_t state;
          void'(aqf_tb_pkg::flash.get_unit(die, plane, superblock, page, unit, programmed,
                                           token, lpn, seq));
          if (!programmed || longint'(lpn) >= longint'(aqf_pkg::LogicalUnits)) continue;
          state = ref_model.lpn_state(longint'(lpn));
          if (state.kind != err_model_t::UnitUnmapped && state.seq == seq)
            lpns.push_back(longint'(lpn));
        end
endfunction

// LPNs whose latest copy sits on one block
function automatic void err_live_on_block(int die, int plane, int superblock,
                                          ref longint unsigned lpns[$]);
  lpns.delete();
  for (int page = 0; page < aqf_pkg::SummaryPage; page++)
    for (int unit = 0; unit < aqf_pkg::UnitsPerPage; unit++) begin
      bit programmed;
      longint token;
      logic [31:0] lpn;
      logic [47:0] seq;
      err_model_t::lpn_state_t state;
      void'(aqf_tb_pkg::flash.get_unit(die, plane, superblock, page, unit, programmed, token,
                                       lpn, seq));
      if (!programmed || longint'(lpn) >= longint'(aqf_pkg::LogicalUnits)) continue;
      state = ref_model.lpn_state(longint'(lpn));
      if (state.kind == err_model_t::UnitData && state.seq == seq) lpns.push_back(longint'(lpn));
    end
endfunction

// Commands of the test itself, waited for by tag. host.wait_done() would
// also wait for the background traffic, which never pauses.
task automatic err_send(aqf_pkg::host_op_e op, longint lpn, int length);
  int tag;
  send_cmd(op, lpn, length, tag);
  err_tags.push_back(tag);
  err_tag_seen.push_back(err_cpls.of(tag));
endtask

task automatic err_wait_mine();
  while (err_tags.size() != 0) begin
    int tag = err_tags.pop_front();
    int seen = err_tag_seen.pop_front();
    while (err_cpls.of(tag) <= seen) @(posedge clk);
  end
endtask

// Random traffic on its own LPN range until err_traffic_stop
task automatic err_traffic_start(longint base, int span, int gap);
  err_traffic_stop = 1'b0;
  err_traffic_done = 0;
  fork
    while (!err_traffic_stop) begin
      random_traffic(1, base, span);
      err_traffic_done++;
      wait_cycles($urandom_range(0, gap));
    end
  join_none
endtask

task automatic err_traffic_end();
  err_traffic_stop = 1'b1;
  wait_cycles(1);
  host.wait_done();
  $display("background traffic: %0d commands", err_traffic_done);
endtask

// Free count sampled through the registers until err_free_watch_end. The
// reserve must never empty while GC can make progress.
bit err_free_watch_stop;
int err_free_samples;
int unsigned err_free_min;

task automatic err_free_watch_start(int period);
  err_free_watch_stop = 1'b0;
  err_free_samples = 0;
  err_free_min = aqf_pkg::Superblocks;
  fork
    while (!err_free_watch_stop) begin
      int unsigned free_count;
      wait_cycles(period);
      err_reg_read(aqf_tb_pkg::RegFreeCount, free_count);
      err_free_samples++;
      if (free_count < err_free_min) err_free_min = free_count;
      if (free_count == 0) error("free count reached 0");
    end
  join_none
endtask

task automatic err_free_watch_end();
  err_free_watch_stop = 1'b1;
  $display("free count: %0d samples, lowest %0d", err_free_samples, err_free_min);
  if (err_free_samples == 0) error("the free count was never sampled");
endtask

task automatic err_write_range(longint first, int count, int length);
  for (longint lpn = first; lpn < first + count; lpn += length)
    err_send(aqf_pkg::HostWrite, lpn, (first + count - lpn < length) ? first + count - lpn : length);
endtask

task automatic err_read_each(longint unsigned lpns[$]);
  foreach (lpns[i]) err_send(aqf_pkg::HostRead, lpns[i], 1);
endtask

// Host writes on a fresh range until the superblock has closed. Lengths of
// 8 and 4 feed both the cold and the hot stream.
task automatic err_close(int superblock, ref longint next_lpn);
  aqf_pkg::sb_state_e state;
  int rounds = 0;
  do begin
    err_write_range(next_lpn, 64, 8);
    err_write_range(next_lpn + 64, 32, 4);
    next_lpn += 96;
    err_wait_mine();
    err_state(superblock, state);
    rounds++;
  end while (state == aqf_pkg::SbOpen && rounds < 40);
  if (state == aqf_pkg::SbOpen) error($sformatf("superblock %0d never closed", superblock));
  else $display("superblock %0d state %s at cycle %0d", superblock, state.name(), cycle);
endtask

// GC of one superblock up to its erase. Most of its live LPNs are trimmed
// (except those in keep) so the greedy choice takes it first, and the
// watermarks are raised so GC runs at once. Returns the erases of it.
task automatic err_collect(int superblock, longint unsigned keep[$], int trim_percent,
                           longint after_cycle, ref err_op_t erases[$]);
  longint unsigned live[$];
  int trims = 0;
  int scanned;
  int dies_erased = 0;
  int dies_good = 0;
  longint start = cycle;
  aqf_pkg::block_mask_t retired;

  err_retired(superblock, retired);
  for (int die = 0; die < aqf_pkg::Dies; die++)
    if (~retired[die * aqf_pkg::Planes +: aqf_pkg::Planes] != '0) dies_good++;
  err_live_in(superblock, live);
  foreach (live[i]) begin
    bit kept = 1'b0;
    foreach (keep[k]) if (keep[k] == live[i]) kept = 1'b1;
    if (!kept && $urandom_range(0, 99) < trim_percent) begin
      err_send(aqf_pkg::HostTrim, live[i], 1);
      trims++;
    end
  end
  err_wait_mine();
  $display("superblock %0d: %0d live LPNs, %0d trimmed before GC", superblock, live.size(),
           trims);

  erases.delete();
  scanned = 0;
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::Superblocks - 1);
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::Superblocks - 1);
  while (dies_erased < dies_good && cycle - start < 2_000_000) begin
    wait_cycles(100);
    while (scanned < aqf_tb_pkg::flash.log.size()) begin
      err_op_t op = aqf_tb_pkg::flash.log[scanned];
      scanned++;
      if (op.op == aqf_pkg::FlashErase && op.block == superblock && op.issue_cycle > after_cycle)
        erases.push_back(op);
    end
    dies_erased = 0;
    foreach (erases[i]) if (erases[i].complete_cycle != 0) dies_erased++;
  end
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::DefaultGcStart);
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::DefaultGcStop);
  if (dies_erased < dies_good)
    error($sformatf("superblock %0d erased on %0d of %0d dies by GC", superblock, dies_erased,
                    dies_good));
  else $display("superblock %0d erased on %0d dies by cycle %0d", superblock, erases.size(),
                cycle);
endtask

// No map entry may point into a retired block
task automatic err_check_retired_unmapped(longint unsigned lpn_count);
  aqf_pkg::block_mask_t retired[];
  int pointing = 0;
  retired = new[aqf_pkg::Superblocks];
  foreach (retired[sb]) err_retired(sb, retired[sb]);
  for (longint unsigned lpn = 0; lpn < lpn_count; lpn++) begin
    aqf_pkg::map_entry_t entry = tb_map_entry(lpn);
    aqf_pkg::pua_t pua;
    if (!aqf_pkg::entry_is_pua(entry)) continue;
    pua = aqf_pkg::entry_to_pua(entry);
    if (retired[pua.superblock][int'(pua.die) * aqf_pkg::Planes + int'(pua.plane)]) begin
      pointing++;
      if (pointing <= 10)
        error($sformatf("LPN 0x%0h maps into retired block: %s", lpn,
                        aqf_ref_pkg::aqf_invariants::pua_text(pua)));
    end
  end
  if (pointing > 10) error($sformatf("%0d LPNs map into retired blocks", pointing));
endtask

// Quiesce, model and map invariants, the log emptied and its overflow
task automatic err_finish(longint unsigned lpn_count);
  int unsigned overflow;
  check_invariants(lpn_count);
  err_check_retired_unmapped(lpn_count);
  err_read_log();
  err_reg_read(ErrRegLogOverflow, overflow);
  $display("error log: %0d records read, overflow %0d; %0d LPNs made unreadable, %0d turned lost",
           err_records.size(), overflow, err_predict.unreadable_lpns.size(),
           err_predict.lost_lpns.size());
  ref_finish();
endtask

// Program fails

// A program fail on one plane of one die in a stripe. The units of the
// failed plane are re-issued and read back, the block is retired and
// logged, and the superblock is later collected and erased without the
// retired block.
task automatic test_err_program_fail_stripe();
  err_op_t hit;
  err_op_t erases[$];
  aqf_pkg::flash_unit_t failed[$];
  longint unsigned failed_lpns[$];
  longint unsigned keep[$];
  longint next_lpn = 2000;
  aqf_pkg::plane_mask_t fail_planes = 2'b10;
  int fail_die = 1;
  int superblock;
  int record;
  int unsigned refused;

  err_start();
  err_traffic_start(4000, 600, 40);
  fork
    err_arm_program_fail(fail_die, 3, fail_planes, hit);
    err_write_range(0, 1200, 8);
  join
  superblock = hit.block;
  err_wait_complete(hit);
  if (hit.status != aqf_pkg::FlashProgramFail)
    error($sformatf("armed program ended %s", hit.status.name()));

  // Reads of the failed units while they are re-issued
  err_units_on_planes(hit, fail_planes, failed);
  foreach (failed[i]) failed_lpns.push_back(longint'(failed[i].lpn));
  $display("%0d data units on the failed plane", failed_lpns.size());
  if (failed_lpns.size() == 0) error("the failed program held no data unit on the failed plane");
  err_read_each(failed_lpns);

  // Other dies of the stripe passed
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op == aqf_pkg::FlashProgram && op.block == superblock && op.page == 3 &&
        op.die != fail_die && op.finished && op.status != aqf_pkg::FlashPass)
      error($sformatf("program of die %0d in the stripe ended %s", op.die, op.status.name()));
  end

  err_wait_record(aqf_pkg::ErrProgramFail, superblock, 100, record);
  if (record < 0) error("no program fail record in the error log");
  else begin
    if (err_records[record].die != fail_die || err_records[record].planes != int'(fail_planes) ||
        err_records[record].page != 3)
      error($sformatf("program fail record die %0d planes %b page %0d, expected die %0d planes %b page 3",
                      err_records[record].die, err_records[record].planes, err_records[record].page,
                      fail_die, fail_planes));
    err_check_irq();
  end
  err_wait_retired(superblock, aqf_pkg::block_mask_t'(fail_planes) << (fail_die * aqf_pkg::Planes),
                   400);

  // Re-issued units point away from the failed block and read back
  err_wait_mine();
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  foreach (failed[i]) begin
    aqf_pkg::map_entry_t entry;
    aqf_pkg::pua_t pua;
    err_model_t::lpn_state_t state = ref_model.lpn_state(longint'(failed[i].lpn));
    if (state.seq != failed[i].seq) continue;
    err_map_read(longint'(failed[i].lpn), entry);
    pua = aqf_pkg::entry_to_pua(entry);
    if (!aqf_pkg::entry_is_pua(entry) ||
        (int'(pua.superblock) == superblock && int'(pua.die) == fail_die &&
         fail_planes[pua.plane]))
      error($sformatf("LPN 0x%0h still has entry 0x%08h after its re-issue", failed[i].lpn,
                      entry));
  end
  err_read_each(failed_lpns);

  // Collect the superblock, keeping the re-issued LPNs live
  err_close(superblock, next_lpn);
  foreach (failed_lpns[i]) keep.push_back(failed_lpns[i]);
  err_collect(superblock, keep, 80, hit.complete_cycle, erases);
  foreach (erases[i])
    if (erases[i].die == fail_die && (erases[i].planes & fail_planes) != '0)
      error($sformatf("erase of superblock %0d on die %0d includes retired planes %b", superblock,
                      fail_die, erases[i].planes));
  err_reg_read(aqf_tb_pkg::RegEraseRefused, refused);
  if (refused != 0) error($sformatf("ERASE_REFUSED is %0d after the collection", refused));
  err_read_each(failed_lpns);
  err_traffic_end();
  err_finish(4600);
endtask

// Host writes and trims of units while their program fail is handled.
// The host data must win over the re-issue.
task automatic test_err_program_fail_overwrite();
  int raced = 0;
  int before_reissue = 0;
  longint unsigned raced_lpns[$];

  err_start();
  err_traffic_start(4000, 600, 60);
  for (int round = 0; round < 4; round++) begin
    err_op_t hit;
    aqf_pkg::flash_unit_t failed[$];
    aqf_pkg::plane_mask_t planes = aqf_pkg::plane_mask_t'(1 << (round % aqf_pkg::Planes));
    longint accepted[longint unsigned];
    automatic longint first = round * 600;
    fork
      err_write_range(first, 600, 8);
    join_none
    err_arm_program_fail(round % aqf_pkg::Dies, 3 * (round % aqf_pkg::Wordlines), planes, hit);
    while (!hit.finished) @(posedge clk);

    // Overwrite and trim at once, before the fail completion is even taken
    err_units_on_planes(hit, planes, failed);
    foreach (failed[i]) begin
      longint unsigned lpn = longint'(failed[i].lpn);
      if (ref_model.lpn_state(lpn).seq != failed[i].seq) continue;
      err_send((i % 3 == 2) ? aqf_pkg::HostTrim : aqf_pkg::HostWrite, lpn, 1);
      accepted[lpn] = cycle;
      raced_lpns.push_back(lpn);
      raced++;
    end
    err_wait_mine();
    err_read_each(raced_lpns);

    // How many host commands were sent before the re-issued copy was
    // programmed, found by its LPN and sequence number
    foreach (failed[i]) begin
      longint unsigned lpn = longint'(failed[i].lpn);
      if (!accepted.exists(lpn)) continue;
      foreach (aqf_tb_pkg::flash.log[k]) begin
        err_op_t op = aqf_tb_pkg::flash.log[k];
        bit found = 1'b0;
        if (op.op != aqf_pkg::FlashProgram || op == hit || op.issue_cycle < hit.issue_cycle)
          continue;
        foreach (op.beats[b])
          if (op.beats[b].lpn == failed[i].lpn && op.beats[b].seq == failed[i].seq) found = 1'b1;
        if (found && op.issue_cycle > accepted[lpn]) before_reissue++;
        if (found) break;
      end
    end
  end
  $display("program_fail_overwrite: %0d overwrites and trims, %0d sent before the re-issued program",
           raced, before_reissue);
  if (raced == 0) error("no overwrite or trim raced a re-issue");
  err_traffic_end();
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  err_read_each(raced_lpns);
  err_read_log();
  if (err_count_kind(aqf_pkg::ErrProgramFail) < 4)
    error($sformatf("%0d program fail records for 4 fails", err_count_kind(aqf_pkg::ErrProgramFail)));
  err_finish(4600);
endtask

// A program fail on a summary page
task automatic test_err_summary_fail();
  err_op_t hit;
  err_op_t erases[$];
  longint unsigned live[$];
  longint unsigned keep[$];
  longint next_lpn = 2000;
  aqf_pkg::plane_mask_t fail_planes = 2'b01;
  int record;
  int superblock;
  int unsigned refused;

  err_start();
  err_traffic_start(4000, 600, 60);
  fork
    err_arm_program_fail(0, aqf_pkg::SummaryPage, fail_planes, hit);
    err_write_range(0, 1400, 8);
  join
  superblock = hit.block;
  err_wait_complete(hit);
  if (hit.status != aqf_pkg::FlashProgramFail)
    error($sformatf("armed summary program ended %s", hit.status.name()));

  err_wait_record(aqf_pkg::ErrProgramFail, superblock, 100, record);
  if (record < 0) error("no program fail record for the summary page");
  else begin
    if (err_records[record].die != 0 || err_records[record].planes != int'(fail_planes) ||
        err_records[record].page != aqf_pkg::SummaryPage)
      error($sformatf("summary fail record die %0d planes %b page %0d, expected die 0 planes %b page %0d",
                      err_records[record].die, err_records[record].planes,
                      err_records[record].page, fail_planes, aqf_pkg::SummaryPage));
    err_check_irq();
  end
  if (err_count_kind(aqf_pkg::ErrSummaryLost) != 0)
    error("a summary lost record for a fail of the summary program itself");
  err_wait_retired(superblock, aqf_pkg::block_mask_t'(fail_planes), 400);

  // Every LPN of the block reads back, then the superblock is collected
  err_live_in(superblock, live);
  err_wait_mine();
  err_read_each(live);
  err_close(superblock, next_lpn);
  err_collect(superblock, keep, 80, hit.complete_cycle, erases);
  err_reg_read(aqf_tb_pkg::RegEraseRefused, refused);
  if (refused != 0) error($sformatf("ERASE_REFUSED is %0d after the collection", refused));
  err_traffic_end();
  err_finish(4600);
endtask

// Erase fails

// Arms an erase fail on the next erase that shows up. The planes of every
// die named in fail_mask fail (bit die * Planes + plane), injected while
// the erases run.
task automatic err_arm_erase_fail(aqf_pkg::block_mask_t fail_mask, int avoid_block,
                                  output int block);
  int scanned = aqf_tb_pkg::flash.log.size();
  block = -1;
  while (block < 0) begin
    @(posedge clk);
    while (scanned < aqf_tb_pkg::flash.log.size() && block < 0) begin
      err_op_t op = aqf_tb_pkg::flash.log[scanned];
      scanned++;
      if (op.op == aqf_pkg::FlashErase && !op.finished && op.block != avoid_block &&
          !err_erase_started(op.block))
        block = op.block;
    end
  end
  for (int die = 0; die < aqf_pkg::Dies; die++) begin
    aqf_pkg::plane_mask_t planes = fail_mask[die * aqf_pkg::Planes +: aqf_pkg::Planes];
    if (planes != '0) aqf_tb_pkg::flash.inject_erase_fail(die, block, planes);
  end
  $display("erase fail %b armed on superblock %0d at cycle %0d", fail_mask, block, cycle);
endtask

// Some die of the block's current erase has already ended. The episode
// starts after the block's last program.
function automatic bit err_erase_started(int block);
  longint last_program = -1;
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.block != block) continue;
    if (op.op == aqf_pkg::FlashProgram) last_program = op.issue_cycle;
  end
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op == aqf_pkg::FlashErase && op.block == block && op.issue_cycle > last_program &&
        op.finished)
      return 1'b1;
  end
  return 1'b0;
endfunction

// Erases after this cycle of the block that failed
function automatic void err_erase_results(int block, longint after, output int fails,
                                          output aqf_pkg::block_mask_t failed,
                                          output longint last);
  fails = 0;
  failed = '0;
  last = 0;
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op != aqf_pkg::FlashErase || op.block != block || op.issue_cycle < after) continue;
    if (op.status == aqf_pkg::FlashEraseFail) begin
      fails++;
      failed |= aqf_pkg::block_mask_t'(op.fail_planes) << (op.die * aqf_pkg::Planes);
    end
    if (op.complete_cycle > last) last = op.complete_cycle;
  end
endfunction

// No program to a failed block after its erase fail, and none at all to a
// retired superblock
function automatic void err_check_no_program(int block, aqf_pkg::block_mask_t blocks,
                                             longint after);
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    aqf_pkg::plane_mask_t planes;
    if (op.op != aqf_pkg::FlashProgram || op.block != block || op.issue_cycle < after) continue;
    planes = blocks[op.die * aqf_pkg::Planes +: aqf_pkg::Planes];
    if ((op.planes & planes) != '0)
      error($sformatf("program of superblock %0d die %0d planes %b page %0d at cycle %0d, after its erase fail at %0d",
                      block, op.die, op.planes, op.page, op.issue_cycle, after));
  end
endfunction

// An erase fail retiring one plane, then one retiring the superblock whole
task automatic test_err_erase_fail();
  aqf_pkg::block_mask_t plane_fail = aqf_pkg::block_mask_t'(2'b10) << aqf_pkg::Planes;
  aqf_pkg::block_mask_t whole_fail = '0;
  aqf_pkg::block_mask_t mask;
  aqf_pkg::block_mask_t failed;
  aqf_pkg::sb_state_e state;
  longint armed_at;
  longint plane_failed_at;
  longint last;
  int plane_block;
  int whole_block;
  int fails;
  int record;
  int unsigned refused;
  int unsigned free_count;
  int unsigned min_good;

  err_start();

  // Fail blocks until fewer than MIN_GOOD_BLOCKS are left
  err_reg_read(aqf_tb_pkg::RegMinGoodBlocks, min_good);
  for (int b = 0; b < aqf_pkg::BlocksPerSuperblock - int'(min_good) + 1; b++) whole_fail[b] = 1'b1;

  err_write_range(0, 2400, 8);
  err_traffic_start(0, 3000, 20);
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::Superblocks - 1);
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::Superblocks - 1);

  // One plane of one die
  armed_at = cycle;
  err_arm_erase_fail(plane_fail, -1, plane_block);
  err_wait_retired(plane_block, plane_fail, 400);
  err_erase_results(plane_block, armed_at, fails, failed, plane_failed_at);
  if (failed != plane_fail) error($sformatf("superblock %0d erase failed blocks %b, armed %b",
                                            plane_block, failed, plane_fail));
  err_wait_record(aqf_pkg::ErrEraseFail, plane_block, 20, record);
  if (record < 0) error($sformatf("no erase fail record for superblock %0d (one plane)", plane_block));
  else err_check_irq();

  // A superblock left below MIN_GOOD_BLOCKS
  armed_at = cycle;
  err_arm_erase_fail(whole_fail, plane_block, whole_block);
  err_wait_retired(whole_block, whole_fail, 400);
  err_wait_record(aqf_pkg::ErrEraseFail, whole_block, 20, record);
  if (record < 0) error($sformatf("no erase fail record for superblock %0d (retired)", whole_block));
  else err_check_irq();

  // GC and traffic go on, and the retired superblock never comes back
  wait_cycles(300000);
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::DefaultGcStart);
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::DefaultGcStop);
  err_traffic_end();
  err_erase_results(whole_block, armed_at, fails, failed, last);
  err_check_no_program(whole_block, '1, last);
  err_check_no_program(plane_block, plane_fail, plane_failed_at);
  err_state(whole_block, state);
  if (state != aqf_pkg::SbRetired)
    error($sformatf("superblock %0d state %s with %0d good blocks, expected SbRetired", whole_block,
                    state.name(), aqf_pkg::BlocksPerSuperblock - $countones(whole_fail)));
  err_reg_read(aqf_tb_pkg::RegFreeCount, free_count);
  err_reg_read(aqf_tb_pkg::RegEraseRefused, refused);
  $display("erase_fail: plane fail on superblock %0d, retired superblock %0d, free count %0d, %0d erases seen",
           plane_block, whole_block, free_count, flash_erase_count());
  if (refused != 0) error($sformatf("ERASE_REFUSED is %0d", refused));
  err_finish(3000);
endtask

function automatic int flash_erase_count();
  int count = 0;
  foreach (aqf_tb_pkg::flash.log[i]) if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashErase) count++;
  return count;
endfunction

// Uncorrectable reads

// Picks the unit holding the latest copy of each LPN through the map and
// makes it uncorrectable
task automatic err_make_unreadable(longint unsigned lpns[$], ref longint unsigned done[$]);
  foreach (lpns[i]) begin
    aqf_pkg::map_entry_t entry;
    longint unsigned lpn;
    string why;
    err_map_read(lpns[i], entry);
    if (!aqf_pkg::entry_is_pua(entry)) begin
      error($sformatf("LPN 0x%0h has entry 0x%08h, not a PUA", lpns[i], entry));
      continue;
    end
    if (!err_predict.make_unreadable(aqf_pkg::entry_to_pua(entry), lpn, why) || lpn != lpns[i])
      error($sformatf("LPN 0x%0h at entry 0x%08h could not be made unreadable: %s (unit LPN 0x%0h)",
                      lpns[i], entry, why, lpn));
    else begin
      done.push_back(lpns[i]);
      err_unreadable_pua[lpns[i]] = aqf_pkg::entry_to_pua(entry);
    end
  end
endtask

// Uncorrectable host reads complete uncorrectable at the lowest failing LPN
task automatic test_err_host_uncorrectable();
  longint unsigned bad[$] = '{105, 110, 131, 132};
  longint unsigned done[$];
  int unsigned count;
  int record;

  // LPN 132 is written by the command of LPNs 132 to 139, which is still in
  // flight when the flushes are accepted, so the second flush covers it
  err_start();
  err_write_range(100, 64, 8);
  err_send(aqf_pkg::HostFlush, 100, 32);
  err_send(aqf_pkg::HostFlush, 132, 32);
  err_wait_mine();
  err_make_unreadable(bad, done);

  err_traffic_start(1000, 400, 30);
  err_send(aqf_pkg::HostRead, 100, 8);
  err_send(aqf_pkg::HostRead, 106, 32);
  err_send(aqf_pkg::HostRead, 111, 20);
  err_send(aqf_pkg::HostRead, 120, 20);
  err_send(aqf_pkg::HostRead, 132, 1);
  err_send(aqf_pkg::HostRead, 90, 20);
  err_send(aqf_pkg::HostRead, 150, 20);
  err_send(aqf_pkg::HostRead, 130, 4);
  for (int i = 0; i < 40; i++) err_send(aqf_pkg::HostRead, $urandom_range(95, 140), $urandom_range(1, 12));
  err_wait_mine();

  // The spec's kind 5 record for an uncorrectable host read
  err_wait_record(aqf_pkg::ErrHostUncorrectable, -1, 5, record);
  if (record < 0) error("no uncorrectable host read record in the error log");
  else if (record >= 0) begin
    bit known = 1'b0;
    foreach (bad[i]) if (err_records[record].lpn == bad[i]) known = 1'b1;
    if (!known) error($sformatf("uncorrectable host read record with LPN 0x%0h",
                                err_records[record].lpn));
  end

  // Each of them names the die, superblock and page where its unit was read,
  // unless GC found the unit first and its entry became lost
  foreach (err_records[i]) begin
    aqf_pkg::pua_t pua;
    bit lost = 1'b0;
    if (err_records[i].kind != aqf_pkg::ErrHostUncorrectable) continue;
    if (!err_unreadable_pua.exists(err_records[i].lpn)) continue;
    foreach (err_records[j])
      if (err_records[j].kind == aqf_pkg::ErrGcLost && err_records[j].lpn == err_records[i].lpn)
        lost = 1'b1;
    if (lost) continue;
    pua = err_unreadable_pua[err_records[i].lpn];
    if (err_records[i].die != int'(pua.die) || err_records[i].block != int'(pua.superblock) ||
        err_records[i].page != int'(pua.page))
      error($sformatf("kind 5 record of LPN 0x%0h names die %0d superblock %0d page %0d, %s",
                      err_records[i].lpn, err_records[i].die, err_records[i].block,
                      err_records[i].page, $sformatf("the unit is at %0d, %0d, %0d", pua.die,
                                                     pua.superblock, pua.page)));
  end

  // A rewrite and a trim make two of them readable again
  err_send(aqf_pkg::HostWrite, 110, 1);
  err_send(aqf_pkg::HostTrim, 105, 1);
  err_send(aqf_pkg::HostRead, 100, 32);
  err_send(aqf_pkg::HostRead, 104, 8);
  err_traffic_end();
  err_finish(1400);
endtask

// An uncorrectable GC relocation read turns its entry lost
task automatic test_err_gc_lost();
  longint unsigned live[$];
  longint unsigned chosen[$];
  longint unsigned done[$];
  err_op_t erases[$];
  aqf_pkg::map_entry_t entry;
  longint next_lpn = 2000;
  int unsigned lost_before;
  int unsigned lost_after;
  int unsigned refused;
  int superblock;

  err_start();
  err_write_range(0, 1200, 8);
  err_send(aqf_pkg::HostFlush, 0, 32);
  err_wait_mine();
  err_map_read(0, entry);
  superblock = int'(aqf_pkg::entry_to_pua(entry).superblock);
  err_close(superblock, next_lpn);
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();

  // Three live units of the superblock
  err_live_in(superblock, live);
  for (int i = 0; i < live.size() && chosen.size() < 3; i += live.size() / 3 + 1)
    chosen.push_back(live[i]);
  err_make_unreadable(chosen, done);
  $display("gc_lost: superblock %0d, LPNs made unreadable: %p", superblock, done);
  err_read_each(done);
  err_wait_mine();

  err_reg_read(ErrRegGcLostUnits, lost_before);
  err_traffic_start(4000, 600, 60);
  err_collect(superblock, done, 85, cycle, erases);
  err_reg_read(ErrRegGcLostUnits, lost_after);
  err_reg_read(aqf_tb_pkg::RegEraseRefused, refused);
  if (refused != 0) error($sformatf("ERASE_REFUSED is %0d after the collection", refused));
  if (err_predict.lost_lpns.size() != done.size())
    error($sformatf("%0d of %0d unreadable LPNs seen failing a GC read", err_predict.lost_lpns.size(),
                    done.size()));
  if (lost_after - lost_before != err_predict.lost_lpns.size())
    error($sformatf("GC_LOST_UNITS went up by %0d, %0d relocation reads failed",
                    lost_after - lost_before, err_predict.lost_lpns.size()));

  // One record each, with the unit's place and LPN
  err_read_log();
  foreach (done[i]) begin
    bit found = 1'b0;
    foreach (err_records[r])
      if (err_records[r].kind == aqf_pkg::ErrGcLost && err_records[r].lpn == done[i]) begin
        found = 1'b1;
        if (err_records[r].block != superblock)
          error($sformatf("lost GC read record of LPN 0x%0h names superblock %0d, expected %0d",
                          done[i], err_records[r].block, superblock));
      end
    if (!found) error($sformatf("no lost GC read record for LPN 0x%0h", done[i]));
  end

  // Reads see lost, then a write and a trim clear two of them
  err_read_each(done);
  err_wait_mine();
  foreach (done[i]) begin
    err_map_read(done[i], entry);
    if (entry != aqf_pkg::MapLost)
      error($sformatf("LPN 0x%0h entry 0x%08h after its lost GC read", done[i], entry));
  end
  if (done.size() >= 2) begin
    err_send(aqf_pkg::HostWrite, done[0], 1);
    err_send(aqf_pkg::HostTrim, done[1], 1);
  end
  err_read_each(done);
  err_traffic_end();
  err_finish(4600);
endtask

// An unreadable summary page with an unreadable live unit under it. GC must
// read every unit of that block for its spare LPN, move the live ones, and
// find the unit it cannot read by the map sweep, which swaps its LPN to
// lost. The superblock is then erased.
task automatic test_err_summary_unit_lost();
  longint unsigned on_block[$];
  longint unsigned keep[$];
  longint unsigned bad[$];
  longint unsigned done[$];
  err_op_t erases[$];
  aqf_pkg::map_entry_t entry;
  aqf_pkg::pua_t pua;
  longint next_lpn = 2000;
  longint armed;
  longint summary_failed = 0;
  longint unsigned bad_lpn;
  int superblock;
  int die;
  int plane;
  int record = -1;
  int positions_read = 0;
  int spare_reads = 0;
  int unsigned lost_before;
  int unsigned lost_after;
  int unsigned refused;

  err_start();
  err_free_watch_start(2000);
  err_write_range(0, 1200, 8);
  err_send(aqf_pkg::HostFlush, 0, 32);
  err_wait_mine();
  err_map_read(0, entry);
  pua = aqf_pkg::entry_to_pua(entry);
  superblock = int'(pua.superblock);
  die = int'(pua.die);
  plane = int'(pua.plane);
  err_close(superblock, next_lpn);
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();

  // Every summary unit of the block unreadable, and one live unit under it
  for (int unit = 0; unit < aqf_pkg::SummaryHandles; unit++) begin
    bit programmed;
    longint token;
    logic [31:0] lpn;
    logic [47:0] seq;
    void'(aqf_tb_pkg::flash.get_unit(die, plane, superblock, aqf_pkg::SummaryPage, unit,
                                     programmed, token, lpn, seq));
    if (!programmed) error($sformatf("summary unit %0d of superblock %0d die %0d plane %0d not programmed",
                                     unit, superblock, die, plane));
    aqf_tb_pkg::flash.inject_uncorrectable(die, plane, superblock, aqf_pkg::SummaryPage, unit);
  end
  err_live_on_block(die, plane, superblock, on_block);
  if (on_block.size() < 2) error($sformatf("%0d live units on the block", on_block.size()));
  bad.push_back(on_block[on_block.size() / 2]);
  err_make_unreadable(bad, done);
  if (done.size() != 1) begin
    error("no live unit of the block could be made unreadable");
    err_finish(4600);
    return;
  end
  bad_lpn = done[0];
  $display("summary_unit_lost: superblock %0d die %0d plane %0d, %0d live units on the block, LPN 0x%0h unreadable",
           superblock, die, plane, on_block.size(), bad_lpn);
  err_read_each(done);
  err_wait_mine();

  // Collect the superblock, keeping every live unit of the block
  foreach (on_block[i]) keep.push_back(on_block[i]);
  err_reg_read(ErrRegGcLostUnits, lost_before);
  armed = cycle;
  err_traffic_start(4000, 600, 60);
  err_collect(superblock, keep, 80, armed, erases);
  err_reg_read(aqf_tb_pkg::RegEraseRefused, refused);
  if (refused != 0) error($sformatf("ERASE_REFUSED is %0d after the collection", refused));

  // The summary read failed, and every unit of the block was read after it
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op == aqf_pkg::FlashRead && !op.to_host && op.issue_cycle > armed &&
        op.die == die && op.planes[plane] && op.block == superblock &&
        op.page == aqf_pkg::SummaryPage && op.finished &&
        op.status == aqf_pkg::FlashUncorrectable && summary_failed == 0)
      summary_failed = op.complete_cycle;
  end
  if (summary_failed == 0) error("no summary read of the block failed during the collection");
  else begin
    for (int page = 0; page < aqf_pkg::SummaryPage; page++)
      for (int unit = 0; unit < aqf_pkg::UnitsPerPage; unit++) begin
        int reads = 0;
        foreach (aqf_tb_pkg::flash.log[i]) begin
          err_op_t op = aqf_tb_pkg::flash.log[i];
          if (op.op == aqf_pkg::FlashRead && !op.to_host && op.issue_cycle >= summary_failed &&
              op.die == die && op.planes[plane] && op.block == superblock && op.page == page &&
              op.unit == unit)
            reads++;
        end
        spare_reads += reads;
        if (reads != 0) positions_read++;
      end
    $display("summary_unit_lost: summary read failed at cycle %0d, %0d of %0d units of the block read after it (%0d reads)",
             summary_failed, positions_read, aqf_pkg::SummaryEntries, spare_reads);
    if (positions_read != aqf_pkg::SummaryEntries)
      error($sformatf("GC read %0d of the %0d units of the block with the unreadable summary",
                      positions_read, aqf_pkg::SummaryEntries));
  end

  // The unreadable unit turned lost, counted and logged once
  err_reg_read(ErrRegGcLostUnits, lost_after);
  $display("summary_unit_lost: GC_LOST_UNITS %0d to %0d, predicted lost %p, possibly lost %p",
           lost_before, lost_after, err_predict.lost_lpns, err_predict.maybe_lost_lpns);
  if (err_predict.lost_lpns.size() != 1 || err_predict.lost_lpns[0] != bad_lpn)
    error($sformatf("the GC read of LPN 0x%0h was not seen failing", bad_lpn));
  if (lost_after - lost_before < err_predict.lost_lpns.size() ||
      lost_after - lost_before > err_predict.lost_lpns.size() + err_predict.maybe_lost_lpns.size())
    error($sformatf("GC_LOST_UNITS went up by %0d, %0d units predicted lost and %0d possibly",
                    lost_after - lost_before, err_predict.lost_lpns.size(),
                    err_predict.maybe_lost_lpns.size()));
  err_read_log();
  foreach (err_records[r])
    if (err_records[r].kind == aqf_pkg::ErrGcLost && err_records[r].lpn == bad_lpn) begin
      if (record >= 0) error($sformatf("two lost records for LPN 0x%0h", bad_lpn));
      record = r;
    end
  if (record < 0) error($sformatf("no lost record for LPN 0x%0h", bad_lpn));
  else if (err_records[record].block != superblock || err_records[record].die != die)
    error($sformatf("lost record of LPN 0x%0h names superblock %0d die %0d, expected %0d and %0d",
                    bad_lpn, err_records[record].block, err_records[record].die, superblock,
                    die));

  // Reads see lost, and a write clears it
  err_map_read(bad_lpn, entry);
  if (entry != aqf_pkg::MapLost)
    error($sformatf("LPN 0x%0h entry 0x%08h after the collection, expected lost", bad_lpn,
                    entry));
  if (ref_model.lpn_state(bad_lpn).kind != err_model_t::UnitLost)
    error($sformatf("the model holds LPN 0x%0h as %s, not lost", bad_lpn,
                    ref_model.lpn_state(bad_lpn).kind.name()));
  err_read_each(done);
  err_wait_mine();
  err_send(aqf_pkg::HostWrite, bad_lpn, 1);
  err_wait_mine();
  err_read_each(done);
  err_read_each(on_block);
  err_traffic_end();
  err_free_watch_end();
  err_finish(4600);
endtask

// Fails one plane of the next program or erase that starts on any die. The
// injection is made while the operation runs, as the NAND model decides its
// status when it ends.
task automatic err_arm_next_fail(aqf_pkg::flash_op_e kind);
  int scanned = aqf_tb_pkg::flash.log.size();
  err_op_t hit = null;
  aqf_pkg::plane_mask_t planes = '0;
  int pick;
  while (hit == null) begin
    @(posedge clk);
    while (scanned < aqf_tb_pkg::flash.log.size() && hit == null) begin
      err_op_t op = aqf_tb_pkg::flash.log[scanned];
      scanned++;
      if (op.op == kind && !op.finished && op.planes != '0) hit = op;
    end
  end
  pick = $urandom_range($countones(hit.planes) - 1);
  for (int plane = 0; plane < aqf_pkg::Planes; plane++) begin
    if (hit.planes[plane]) begin
      if (pick == 0) planes[plane] = 1'b1;
      pick--;
    end
  end
  if (kind == aqf_pkg::FlashErase) aqf_tb_pkg::flash.inject_erase_fail(hit.die, hit.block, planes);
  else aqf_tb_pkg::flash.inject_program_fail(hit.die, hit.block, hit.page, planes);
  $display("%s fail armed on die %0d superblock %0d page %0d planes %b at cycle %0d",
           kind.name(), hit.die, hit.block, hit.page, planes, cycle);
endtask

// Every error type at low rates under random traffic with GC running. Two
// program fails and one erase fail are forced at set rounds on top of the
// random rates, because the random draws alone may miss them in a run.
task automatic test_err_mixed();
  int span = 4000;
  int program_fails = 0;
  int erase_fails = 0;
  int unsigned lost_units;
  int unsigned overflow;
  longint unsigned made[$];

  err_start();
  err_write_range(0, span, 16);
  host.wait_done();
  aqf_tb_pkg::flash.program_fail_ppm = 4000;
  aqf_tb_pkg::flash.erase_fail_ppm = 8000;
  apb.apb_write(aqf_tb_pkg::RegGcStop, 16);
  apb.apb_write(aqf_tb_pkg::RegGcStart, 14);
  rand_read_percent = 45;
  rand_write_percent = 45;
  rand_trim_percent = 8;

  for (int round = 0; round < 20; round++) begin
    int unsigned free_count;
    // Forced fails
    if (round == 2 || round == 8) begin
      fork
        err_arm_next_fail(aqf_pkg::FlashProgram);
      join_none
    end
    if (round == 5) begin
      fork
        err_arm_next_fail(aqf_pkg::FlashErase);
      join_none
    end

    random_traffic(100, 0, span);
    err_reg_read(aqf_tb_pkg::RegFreeCount, free_count);
    $display("mixed round %0d at cycle %0d: %0d commands outstanding, free count %0d", round,
             cycle, host.outstanding(), free_count);

    // One or two units of live data made uncorrectable
    repeat ($urandom_range(1, 2)) begin
      longint unsigned lpn = $urandom_range(0, span - 1);
      aqf_pkg::map_entry_t entry;
      longint unsigned spare;
      string why;
      err_map_read(lpn, entry);
      if (aqf_pkg::entry_is_pua(entry) &&
          err_predict.make_unreadable(aqf_pkg::entry_to_pua(entry), spare, why))
        made.push_back(spare);
    end
    if (round % 10 == 9) err_read_log();
  end
  host.wait_done();
  aqf_tb_pkg::flash.program_fail_ppm = 0;
  aqf_tb_pkg::flash.erase_fail_ppm = 0;
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::DefaultGcStart);
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::DefaultGcStop);
  err_read_each(made);
  send_op(aqf_pkg::HostFlush, 0, 32);
  host.wait_done();
  wait_cycles(100000);

  foreach (aqf_tb_pkg::flash.log[i]) begin
    if (aqf_tb_pkg::flash.log[i].status == aqf_pkg::FlashProgramFail) program_fails++;
    if (aqf_tb_pkg::flash.log[i].status == aqf_pkg::FlashEraseFail) erase_fails++;
  end
  err_read_log();
  err_reg_read(ErrRegGcLostUnits, lost_units);
  err_reg_read(ErrRegLogOverflow, overflow);
  $display("mixed: %0d program fails, %0d erase fails, %0d units made unreadable, %0d GC reads failed, %0d lost, %0d maybe lost %p",
           program_fails, erase_fails, made.size(), err_predict.gc_read_fails,
           err_predict.lost_lpns.size(), err_predict.maybe_lost_lpns.size(),
           err_predict.maybe_lost_lpns);
  if (program_fails < 2) error($sformatf("%0d program fails, at least 2 forced", program_fails));
  if (erase_fails == 0) error("no erase fail happened, 1 forced");
  if (overflow == 0 && err_count_kind(aqf_pkg::ErrProgramFail) != program_fails)
    error($sformatf("%0d program fail records for %0d program fails",
                    err_count_kind(aqf_pkg::ErrProgramFail), program_fails));
  if (!err_predict.lost_count_ok(lost_units))
    error($sformatf("GC_LOST_UNITS %0d, %0d lost units predicted and %0d more allowed",
                    lost_units, err_predict.lost_lpns.size(),
                    err_predict.maybe_lost_lpns.size()));
  if (overflow == 0 && err_count_kind(aqf_pkg::ErrGcLost) != int'(lost_units))
    error($sformatf("%0d lost GC read records for GC_LOST_UNITS %0d",
                    err_count_kind(aqf_pkg::ErrGcLost), lost_units));
  err_finish(span);
endtask
