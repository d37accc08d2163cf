// Scoreboard hookup and helpers shared by the top-level tests

// Register offsets
localparam logic [11:0] RefRegId = 12'h000;
localparam logic [11:0] RefRegCtrl = 12'h010;
localparam logic [11:0] RefRegCmd = 12'h014;
localparam logic [11:0] RefRegStatus = 12'h018;
localparam logic [11:0] RefRegPadTimeout = 12'h02C;
localparam logic [11:0] RefRegSeqNextLo = 12'h060;
localparam logic [11:0] RefRegSeqNextHi = 12'h064;
localparam logic [11:0] RefRegEraseRefused = 12'h078;
localparam logic [11:0] RefRegTblCtrl = 12'h0C0;
localparam logic [11:0] RefRegTblIndex = 12'h0C4;
localparam logic [11:0] RefRegTblData = 12'h0C8;
localparam logic [31:0] RefIdValue = 32'h4151_4601;

// Forwards every host-port event to the reference model
class ref_observer extends aqf_tb_pkg::aqf_observer;
  aqf_ref_pkg::aqf_ref_model model;
  int     released[int];
  longint release_count;

  // Per-unit delivery record, for tests that look at how data came back
  bit     delivered_from_flash[int];
  bit     delivered_by_copy[int];
  longint delivery_cycle[int];

  // Cycles by tag of the last accept and completion, and every accept
  longint accept_cycle_of[int];
  longint complete_cycle_of[int];
  longint last_complete_cycle;
  aqf_pkg::host_cpl_t completion_of[int];
  longint accept_log[$];

  function new(aqf_ref_pkg::aqf_ref_model model);
    this.model = model;
  endfunction

  virtual function void on_accept(aqf_pkg::host_cmd_t cmd, longint cycle);
    accept_cycle_of[int'(cmd.tag)] = cycle;
    complete_cycle_of.delete(int'(cmd.tag));
    accept_log.push_back(cycle);
    model.on_accept(cmd, cycle);
  endfunction

  virtual function void on_complete(aqf_pkg::host_cpl_t cpl, longint cycle);
    complete_cycle_of[int'(cpl.tag)] = cycle;
    last_complete_cycle = cycle;
    completion_of[int'(cpl.tag)] = cpl;
    model.on_complete(cpl, cycle);
  endfunction

  virtual function void on_read_data(aqf_pkg::host_dest_t dest, longint token, bit is_zero,
                                     bit from_flash, logic [47:0] spare_seq,
                                     logic [31:0] spare_lpn, longint cycle);
    int key = int'(dest);
    delivered_from_flash[key] = from_flash;
    delivered_by_copy[key] = !from_flash && !is_zero;
    delivery_cycle[key] = cycle;
    model.on_read_data(dest, longint'(token), is_zero, from_flash, spare_seq, spare_lpn, cycle);
  endfunction

  virtual function void on_handle_release(int handle);
    release_count++;
    if (released.exists(handle)) released[handle]++;
    else released[handle] = 1;
  endfunction

  virtual function void on_reset(longint cycle);
    model.reset();
  endfunction
endclass

// Map from a snapshot of the DRAM region, units from the flash array
class ref_backdoor extends aqf_ref_pkg::aqf_ref_backdoor;
  aqf_pkg::map_entry_t map[];

  virtual function aqf_pkg::map_entry_t map_entry(longint unsigned lpn);
    return map[lpn];
  endfunction

  virtual function bit nand_unit(aqf_pkg::pua_t pua, output longint unsigned token,
                                 output logic [31:0] lpn, output logic [47:0] seq);
    bit programmed;
    longint unit_token;
    void'(aqf_tb_pkg::flash.get_unit(int'(pua.die), int'(pua.plane), int'(pua.superblock),
                                     int'(pua.page), int'(pua.unit), programmed, unit_token,
                                     lpn, seq));
    token = longint'(unit_token);
    return programmed;
  endfunction
endclass

aqf_ref_pkg::aqf_ref_model ref_model;
ref_observer ref_obs;
int ref_forwarded = 0;

// Model set-up, with model failures counted by the testbench as they happen
task automatic ref_start(string geometry);
  ref_model = new("ref");
  ref_obs = new(ref_model);
  add_observer(ref_obs);
  watch_axi();
`ifdef AQF_VARIANT_C
  mapc_start_monitor();
`endif
  $display("geometry %s: %0d dies, %0d planes, %0d pages, %0d superblocks, %0d LPNs", geometry,
           aqf_pkg::Dies, aqf_pkg::Planes, aqf_pkg::PagesPerBlock, aqf_pkg::Superblocks,
           aqf_pkg::LogicalUnits);
  fork
    forever begin
      @(posedge clk);
      ref_forward_errors();
    end
  join_none
endtask

function automatic void ref_forward_errors();
  while (ref_forwarded < ref_model.failures.size()) begin
    error({"reference model: ", ref_model.failures[ref_forwarded]});
    ref_forwarded++;
  end
endfunction

// Bring-up with format. The model forgets every LPN.
task automatic ref_bring_up(bit erase);
  ref_model.format();
  bring_up(erase);
endtask

// Sends one command and tells the model the tokens of a write
task automatic send_cmd(aqf_pkg::host_op_e op, longint lpn, int length, output int tag);
  aqf_pkg::host_cmd_t cmd;
  longint unsigned tokens[$];
  aqf_pkg::tag_t free_tag;
  host.alloc_tag(free_tag);
  tag = int'(free_tag);
  ref_obs.complete_cycle_of.delete(tag);
  cmd.op = op;
  cmd.tag = aqf_pkg::tag_t'(tag);
  cmd.lpn = aqf_pkg::host_lpn_t'(lpn);
  cmd.length = aqf_pkg::length_t'(length);
  host.send(cmd);
  if (op == aqf_pkg::HostWrite && !ref_model.is_aborted(cmd)) begin
    foreach (host.last_tokens[i]) tokens.push_back(longint'(host.last_tokens[i]));
    ref_model.note_write_tokens(tag, tokens);
  end
endtask

task automatic send_op(aqf_pkg::host_op_e op, longint lpn, int length);
  int tag;
  send_cmd(op, lpn, length, tag);
endtask

task automatic wait_tag(int tag);
  while (!ref_obs.complete_cycle_of.exists(tag)) @(posedge clk);
endtask

// One command at a time
task automatic send_wait(aqf_pkg::host_op_e op, longint lpn, int length, output int tag);
  send_cmd(op, lpn, length, tag);
  wait_tag(tag);
endtask

// Waits for every command and checks that each completed exactly once
task automatic ref_drain();
  host.wait_done();
  wait_cycles(50);
  ref_model.final_check();
  ref_forward_errors();
endtask

task automatic apb_read_value(logic [11:0] addr, output logic [31:0] data);
  logic slverr;
  apb.apb_read(addr, data, slverr);
  if (slverr) error($sformatf("APB read of 0x%03h raised pslverr", addr));
endtask

// Table 0 through TBL_CTRL, TBL_INDEX and TBL_DATA
task automatic read_valid_count(int superblock, output int unsigned count);
  logic [31:0] value;
  int polls = 0;
  apb.apb_write(RefRegTblIndex, superblock);
  apb.apb_write(RefRegTblCtrl, 32'h8000_0000);
  do begin
    apb_read_value(RefRegTblCtrl, value);
    polls++;
  end while (value[31] && polls < 1000);
  if (value[31]) error($sformatf("TBL_CTRL.GO stuck for superblock %0d", superblock));
  apb_read_value(RefRegTblData, value);
  count = value;
endtask

// Map entry of one LPN for the checks after a quiesce. /D reads the DRAM
// back door. /C reads the translation page named by the last directory
// snapshot from NAND, so read_directory must run after the quiesce.
`ifdef AQF_VARIANT_C
int unsigned directory[];
int map_image_errors = 0;

task automatic dir_access(bit write, int unsigned index, logic [31:0] wdata,
                          output logic [31:0] data);
  logic [31:0] value;
  int polls = 0;
  apb.apb_write(aqf_tb_pkg::RegDirIndex, index);
  if (write) apb.apb_write(aqf_tb_pkg::RegDirData, wdata);
  apb.apb_write(aqf_tb_pkg::RegDirCtrl, 32'h8000_0000 | 32'(write));
  do begin
    apb_read_value(aqf_tb_pkg::RegDirCtrl, value);
    polls++;
  end while (value[31] && polls < 1000);
  if (value[31]) error($sformatf("DIR_CTRL.GO stuck for translation page %0d", index));
  apb_read_value(aqf_tb_pkg::RegDirData, data);
endtask

task automatic read_directory();
  logic [31:0] value;
  directory = new[aqf_pkg::TranslationPages];
  foreach (directory[page]) begin
    dir_access(1'b0, page, '0, value);
    directory[page] = value;
  end
endtask

// Unit k of a translation page holds entries 1024k to 1024k+1023, eight to
// a 32-byte word, entry 0 of a word in its low bits
function automatic aqf_pkg::map_entry_t tb_map_entry(longint unsigned lpn);
  longint unsigned page = lpn / aqf_pkg::EntriesPerTranslationPage;
  int segment = int'((lpn / aqf_pkg::EntriesPerHandle) % 4);
  int word = int'((lpn % aqf_pkg::EntriesPerHandle) / 8);
  aqf_pkg::pua_t pua;
  aqf_tb_pkg::aqf_image image;
  if (page >= directory.size()) begin
    error($sformatf("LPN 0x%0h lies past the %0d translation pages read", lpn, directory.size()));
    return aqf_pkg::MapLost;
  end
  if (directory[page] == aqf_pkg::MapUnmapped) return aqf_pkg::MapUnmapped;
  if (!aqf_pkg::entry_is_pua(directory[page])) return aqf_pkg::MapLost;
  pua = aqf_pkg::entry_to_pua(directory[page]);
  pua.unit = aqf_pkg::unit_t'(segment);
  image = aqf_tb_pkg::flash.get_image(int'(pua.die), int'(pua.plane), int'(pua.superblock),
                                      int'(pua.page), int'(pua.unit));
  if (image == null || !image.words.exists(word)) begin
    map_image_errors++;
    if (map_image_errors <= 10)
      error($sformatf("translation page %0d: %s holds no word %0d for LPN 0x%0h", page,
                      aqf_ref_pkg::aqf_invariants::pua_text(pua), word, lpn));
    return aqf_pkg::MapLost;
  end
  return image.words[word][32*(lpn%8)+:32];
endfunction
`else
function automatic aqf_pkg::map_entry_t tb_map_entry(longint unsigned lpn);
  return dram.read_word(40'(4 * lpn));
endfunction
`endif

// Quiesce, then check the map, the units it names, the valid counts, the
// erase refusals and the handle releases. lpn_count bounds the map walk.
task automatic check_invariants(longint unsigned lpn_count = aqf_pkg::LogicalUnits);
  aqf_ref_pkg::aqf_invariants invariants;
  ref_backdoor backdoor;
  int unsigned valid[];
  logic [31:0] value;

  ref_drain();
`ifdef AQF_VARIANT_C
  $display("check_invariants: quiesce requested at cycle %0d", cycle);
`endif
  quiesce();

  backdoor = new();
  backdoor.map = new[lpn_count];
`ifdef AQF_VARIANT_C
  read_directory();
`endif
  for (longint unsigned lpn = 0; lpn < lpn_count; lpn++) backdoor.map[lpn] = tb_map_entry(lpn);
  for (longint unsigned lpn = lpn_count; lpn < aqf_pkg::LogicalUnits; lpn++)
    if (ref_model.lpn_state(lpn).kind != aqf_ref_pkg::aqf_ref_model::UnitUnmapped) begin
      error($sformatf("invariant walk of %0d LPNs misses written LPN 0x%0h", lpn_count, lpn));
      break;
    end

  valid = new[aqf_pkg::Superblocks];
  foreach (valid[sb]) read_valid_count(sb, valid[sb]);

  invariants = new(ref_model);
  invariants.check_map(backdoor, lpn_count);
`ifdef AQF_VARIANT_C
  invariants.check_directory(backdoor, directory);
`endif
  invariants.check_valid_counts(valid);
  foreach (invariants.failures[i]) error({"invariant: ", invariants.failures[i]});
  $display("invariants: %0d LPNs walked, %0d mapped, %0d errors", lpn_count, invariants.mapped,
           invariants.errors);

  apb_read_value(RefRegEraseRefused, value);
  if (value != 0) error($sformatf("ERASE_REFUSED is %0d", value));
  check_handles();
endtask

// Every write handle must be back. Owned handles may still hold the
// summaries of open superblocks, so they are only counted.
function automatic void check_handles();
  int writes_held = 0;
  int owned_held = 0;
  for (int h = 0; h < aqf_tb_pkg::buffers.size; h++) begin
    if (aqf_tb_pkg::buffers.state[h] == aqf_tb_pkg::HandleWrite) begin
      writes_held++;
      if (writes_held <= 20) error($sformatf("write handle %0d never released", h));
    end
    if (aqf_tb_pkg::buffers.state[h] == aqf_tb_pkg::HandleOwned) owned_held++;
  end
  $display("handles: %0d write handles held, %0d owned handles held, %0d releases seen",
           writes_held, owned_held, ref_obs.release_count);
endfunction

task automatic ref_finish();
  ref_drain();
  $display("%s", ref_model.summary());
endtask

// Random traffic on LPNs base to base+span-1
int rand_read_percent = 45;
int rand_write_percent = 35;
int rand_trim_percent = 17;

function automatic int random_length();
  int pick = $urandom_range(0, 99);
  if (pick < 50) return $urandom_range(1, 4);
  if (pick < 85) return $urandom_range(5, 12);
  return $urandom_range(13, 32);
endfunction

task automatic random_traffic(int commands, longint base, int span);
  for (int i = 0; i < commands; i++) begin
    int pick = $urandom_range(0, 99);
    int length = random_length();
    longint lpn;
    aqf_pkg::host_op_e op;
    if (length > span) length = span;
    lpn = base + $urandom_range(0, span - length);
    if (pick < rand_read_percent) op = aqf_pkg::HostRead;
    else if (pick < rand_read_percent + rand_write_percent) op = aqf_pkg::HostWrite;
    else if (pick < rand_read_percent + rand_write_percent + rand_trim_percent)
      op = aqf_pkg::HostTrim;
    else op = aqf_pkg::HostFlush;
    send_op(op, lpn, length);
  end
endtask

// Flash log look-ups
function automatic int count_programs_open(longint at_cycle);
  int open = 0;
  foreach (aqf_tb_pkg::flash.log[i])
    if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashProgram &&
        aqf_tb_pkg::flash.log[i].issue_cycle <= at_cycle &&
        (aqf_tb_pkg::flash.log[i].complete_cycle == 0 ||
         aqf_tb_pkg::flash.log[i].complete_cycle > at_cycle))
      open++;
  return open;
endfunction

// Global unit location of a token, searched over every data page
function automatic bit find_token(longint unsigned token, output aqf_pkg::pua_t pua);
  for (int sb = 0; sb < aqf_pkg::Superblocks; sb++)
    for (int page = 0; page < aqf_pkg::SummaryPage; page++)
      for (int die = 0; die < aqf_pkg::Dies; die++)
        for (int plane = 0; plane < aqf_pkg::Planes; plane++)
          for (int unit = 0; unit < aqf_pkg::UnitsPerPage; unit++) begin
            bit programmed;
            longint unit_token;
            logic [31:0] lpn;
            logic [47:0] seq;
            void'(aqf_tb_pkg::flash.get_unit(die, plane, sb, page, unit, programmed, unit_token,
                                             lpn, seq));
            if (programmed && longint'(unit_token) == token) begin
              pua.superblock = aqf_pkg::superblock_t'(sb);
              pua.page = aqf_pkg::page_t'(page);
              pua.die = aqf_pkg::die_t'(die);
              pua.plane = aqf_pkg::plane_t'(plane);
              pua.unit = aqf_pkg::unit_t'(unit);
              return 1'b1;
            end
          end
  return 1'b0;
endfunction

// Cycle at which the program that holds this unit passed, or -1
function automatic longint program_pass_cycle(aqf_pkg::pua_t pua);
  longint passed = -1;
  int wordline_page = (int'(pua.page) / 3) * 3;
  foreach (aqf_tb_pkg::flash.log[i]) begin
    if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashProgram &&
        int'(aqf_tb_pkg::flash.log[i].die) == int'(pua.die) &&
        int'(aqf_tb_pkg::flash.log[i].block) == int'(pua.superblock) &&
        int'(aqf_tb_pkg::flash.log[i].page) == wordline_page &&
        aqf_tb_pkg::flash.log[i].planes[pua.plane] &&
        aqf_tb_pkg::flash.log[i].complete_cycle > 0 &&
        aqf_tb_pkg::flash.log[i].status == aqf_pkg::FlashPass)
      passed = aqf_tb_pkg::flash.log[i].complete_cycle;
  end
  return passed;
endfunction

// AXI read requests and responses seen at the block's ports
longint axi_read_requests = 0;
longint axi_read_responses = 0;

task automatic watch_axi();
`ifndef AQF_VARIANT_C
  fork
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        axi_read_requests = 0;
        axi_read_responses = 0;
      end else begin
        if (dut.m_axi_arvalid_o && dut.m_axi_arready_i) axi_read_requests++;
        if (dut.m_axi_rvalid_i && dut.m_axi_rready_o && dut.m_axi_rlast_i) axi_read_responses++;
      end
    end
  join_none
`endif
endtask

// A map read is outstanding: an AXI read in /D, a NAND read into an owned
// handle in /C (a segment load, a write-back merge read or a GC read)
function automatic bit map_read_outstanding();
`ifdef AQF_VARIANT_C
  for (int i = aqf_tb_pkg::flash.log.size() - 1; i >= 0 && i >= aqf_tb_pkg::flash.log.size() - 64;
       i--)
    if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashRead && !aqf_tb_pkg::flash.log[i].to_host &&
        aqf_tb_pkg::flash.log[i].complete_cycle == 0)
      return 1'b1;
  return 1'b0;
`else
  return axi_read_requests > axi_read_responses;
`endif
endfunction

// Statistics
function automatic string stats_text(longint values[$]);
  longint sum = 0;
  longint max_value = 0;
  if (values.size() == 0) return "no samples";
  foreach (values[i]) begin
    sum += values[i];
    if (values[i] > max_value) max_value = values[i];
  end
  return $sformatf("%0d samples, max %0d, mean %0.2f", values.size(), max_value,
                   real'(sum) / values.size());
endfunction

function automatic longint max_of(longint values[$]);
  longint max_value = 0;
  foreach (values[i]) if (values[i] > max_value) max_value = values[i];
  return max_value;
endfunction
