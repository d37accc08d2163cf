// Register tests, compiled inside tb_top

`ifdef AQF_REGS_DPI
import "DPI-C" function int aqf_header_registers();
import "DPI-C" function int aqf_header_fields();
import "DPI-C" function string aqf_header_entry_of(input int field, input int index,
                                                   output int offset, output int mask);
`endif

typedef enum int {
  RegsRo,
  RegsRw,
  RegsW1s,
  RegsW1c,
  RegsWo,
  RegsUnmapped
} regs_access_e;

typedef struct {
  string        name;
  logic [11:0]  offset;
  regs_access_e access;
  logic [31:0]  reset;
  logic [31:0]  mask;
  bit           clamp;
  bit           special;
} regs_spec_t;

// Offsets that aqf_tb_pkg does not name
localparam logic [11:0] RegsMapSetFullWaits = 12'h07C;
localparam logic [11:0] RegsGcStatus = 12'h0A0;
localparam logic [11:0] RegsGcVictimValid = 12'h0A4;
localparam logic [11:0] RegsGcVictimUnits = 12'h0A8;
localparam logic [11:0] RegsGcCreditLo = 12'h0AC;
localparam logic [11:0] RegsGcLostUnits = 12'h0B0;
localparam logic [11:0] RegsGcCreditHi = 12'h0B4;
localparam logic [11:0] RegsWaCtrl = 12'h0B8;
localparam logic [11:0] RegsWriteAmp = 12'h0BC;
localparam logic [11:0] RegsDirCtrl = 12'h0E0;
localparam logic [11:0] RegsDirIndex = 12'h0E4;
localparam logic [11:0] RegsDirData = 12'h0E8;
localparam logic [11:0] RegsLogCount = 12'h100;
localparam logic [11:0] RegsLogOverflow = 12'h104;
localparam logic [11:0] RegsLogKind = 12'h108;
localparam logic [11:0] RegsLogBlock = 12'h10C;
localparam logic [11:0] RegsLogLpn = 12'h110;
localparam logic [11:0] RegsLogPop = 12'h114;
localparam logic [11:0] RegsIrqTest = 12'h148;
localparam logic [11:0] RegsAxiRetryLimit = 12'h14C;

localparam logic [31:0] RegsGo = 32'h8000_0000;
localparam logic [31:0] RegsStatusIdle = 32'h1;
localparam int RegsIrqs = 5;

// Register map from the interface specification
function automatic void regs_spec(output regs_spec_t map[$]);
  logic [31:0] geometry0;
  logic [31:0] geometry1;
  regs_access_e dir_access = aqf_pkg::VariantC ? RegsRw : RegsUnmapped;
  geometry0 = {7'b0, 1'(aqf_pkg::VariantC), 8'(aqf_pkg::Planes), 8'(aqf_pkg::DiesPerChannel),
               8'(aqf_pkg::Channels)};
  geometry1 = {16'(aqf_pkg::Superblocks), 16'(aqf_pkg::PagesPerBlock)};
  map = {};
  map.push_back('{"ID", RegId, RegsRo, 32'h4151_4601, 0, 0, 0});
  map.push_back('{"GEOMETRY0", RegGeometry0, RegsRo, geometry0, 0, 0, 0});
  map.push_back('{"GEOMETRY1", RegGeometry1, RegsRo, geometry1, 0, 0, 0});
  map.push_back('{"GEOMETRY2", RegGeometry2, RegsRo, 32'(aqf_pkg::PuaWidth), 0, 0, 0});
  map.push_back('{"CTRL", RegCtrl, RegsRw, 0, 32'h1, 0, 0});
  map.push_back('{"CMD", RegCmd, RegsW1s, 0, 32'h7, 0, 1});
  map.push_back('{"STATUS", RegStatus, RegsRo, RegsStatusIdle, 0, 0, 0});
  map.push_back('{"GC_START", RegGcStart, RegsRw, 8, 32'hFFFF, 1, 0});
  map.push_back('{"GC_STOP", RegGcStop, RegsRw, 12, 32'hFFFF, 1, 0});
  map.push_back('{"RESERVE", RegReserve, RegsRw, 4, 32'hFFFF, 1, 0});
  map.push_back('{"PAD_TIMEOUT", RegPadTimeout, RegsRw, 4096, 32'hFFFF_FFFF, 0, 0});
  map.push_back('{"COLD_LENGTH", RegColdLength, RegsRw, 8, 32'h3F, 0, 0});
  map.push_back('{"SUSPEND_HOLD", RegSuspendHold, RegsRw, 2000, 32'hFFFF, 0, 0});
  map.push_back('{"SUSPEND_HOLD_LAST", RegSuspendHoldLast, RegsRw, 8000, 32'hFFFF, 0, 0});
  map.push_back('{"ERASE_AGE_LIMIT", RegEraseAgeLimit, RegsRw, 65536, 32'hFFFF_FFFF, 0, 0});
  map.push_back('{"WEAR_THRESHOLD", RegWearThreshold, RegsRw, 1024, 32'hFFFF, 0, 0});
  map.push_back('{"MIN_GOOD_BLOCKS", RegMinGoodBlocks, RegsRw,
                  32'(aqf_pkg::Dies * aqf_pkg::Planes / 2), 32'hFFFF, 0, 0});
  map.push_back('{"MAP_FOOTPRINT", RegMapFootprint, RegsRw, 0, 32'hFFFF, 1, 0});
  map.push_back('{"PAD_HANDLE", RegPadHandle, RegsRw, 0, 32'hFFFF, 0, 0});
  map.push_back('{"MAP_BASE_LO", RegMapBaseLo, RegsRw, 0, 32'hFFFF_FFE0, 0, 0});
  map.push_back('{"MAP_BASE_HI", RegMapBaseHi, RegsRw, 0, 32'hFF, 0, 0});
  map.push_back('{"SEQ_NEXT_LO", RegSeqNextLo, RegsRw, 1, 32'hFFFF_FFFF, 0, 1});
  map.push_back('{"SEQ_NEXT_HI", RegSeqNextHi, RegsRw, 0, 32'hFFFF, 0, 1});
  map.push_back('{"FREE_COUNT", RegFreeCount, RegsRo, 0, 0, 0, 0});
  map.push_back('{"ERASE_SPREAD", RegEraseSpread, RegsRo, 0, 0, 0, 0});
  map.push_back('{"ERASE_REFUSED", RegEraseRefused, RegsRo, 0, 0, 0, 0});
  map.push_back('{"MAP_SET_FULL_WAITS", RegsMapSetFullWaits, RegsRo, 0, 0, 0, 0});
  map.push_back('{"HOST_UNITS_LO", RegHostUnitsLo, RegsRo, 0, 0, 0, 0});
  map.push_back('{"HOST_UNITS_HI", RegHostUnitsHi, RegsRo, 0, 0, 0, 0});
  map.push_back('{"NAND_UNITS_LO", RegNandUnitsLo, RegsRo, 0, 0, 0, 0});
  map.push_back('{"NAND_UNITS_HI", RegNandUnitsHi, RegsRo, 0, 0, 0, 0});
  map.push_back('{"STREAM_UNITS_HOT", RegStreamUnits, RegsRo, 0, 0, 0, 0});
  map.push_back('{"STREAM_UNITS_COLD", RegStreamUnits + 12'h4, RegsRo, 0, 0, 0, 0});
  map.push_back('{"STREAM_UNITS_GC", RegStreamUnits + 12'h8, RegsRo, 0, 0, 0, 0});
  map.push_back('{"STREAM_UNITS_MAP", RegStreamUnits + 12'hC, RegsRo, 0, 0, 0, 0});
  map.push_back('{"GC_STATUS", RegsGcStatus, RegsRo, 0, 0, 0, 0});
  map.push_back('{"GC_VICTIM_VALID", RegsGcVictimValid, RegsRo, 0, 0, 0, 0});
  map.push_back('{"GC_VICTIM_UNITS", RegsGcVictimUnits, RegsRo, 0, 0, 0, 0});
  map.push_back('{"GC_CREDIT_LO", RegsGcCreditLo, RegsRo, 0, 0, 0, 0});
  map.push_back('{"GC_LOST_UNITS", RegsGcLostUnits, RegsRo, 0, 0, 0, 0});
  map.push_back('{"GC_CREDIT_HI", RegsGcCreditHi, RegsRo, 0, 0, 0, 0});
  map.push_back('{"WA_CTRL", RegsWaCtrl, RegsW1s, 0, 32'h1, 0, 1});
  map.push_back('{"WRITE_AMP", RegsWriteAmp, RegsRo, 0, 0, 0, 0});
  map.push_back('{"TBL_CTRL", RegTblCtrl, RegsRw, 0, 32'h11F, 0, 0});
  map.push_back('{"TBL_INDEX", RegTblIndex, RegsRw, 0, 32'hFFFF_FFFF, 0, 0});
  map.push_back('{"TBL_DATA", RegTblData, RegsRw, 0, 32'hFFFF_FFFF, 0, 0});
  map.push_back('{"MAP_CTRL", RegMapCtrl, RegsRw, 0, 32'h3, 0, 0});
  map.push_back('{"MAP_LPN", RegMapLpn, RegsRw, 0, 32'hFFFF_FFFF, 0, 0});
  map.push_back('{"MAP_DATA", RegMapData, RegsRw, 0, 32'hFFFF_FFFF, 0, 0});
  map.push_back('{"MAP_EXPECTED", RegMapExpected, RegsRw, 0, 32'hFFFF_FFFF, 0, 0});
  map.push_back('{"DIR_CTRL", RegsDirCtrl, dir_access, 0, 32'h1, 0, 1});
  map.push_back('{"DIR_INDEX", RegsDirIndex, dir_access, 0, 32'hFFFF_FFFF, 0, 1});
  map.push_back('{"DIR_DATA", RegsDirData, dir_access, 0, 32'hFFFF_FFFF, 0, 1});
  map.push_back('{"ERRLOG_COUNT", RegsLogCount, RegsRo, 0, 0, 0, 0});
  map.push_back('{"ERRLOG_OVERFLOW", RegsLogOverflow, RegsRo, 0, 0, 0, 0});
  map.push_back('{"ERRLOG_KIND", RegsLogKind, RegsRo, 0, 0, 0, 0});
  map.push_back('{"ERRLOG_BLOCK", RegsLogBlock, RegsRo, 0, 0, 0, 0});
  map.push_back('{"ERRLOG_LPN", RegsLogLpn, RegsRo, 0, 0, 0, 0});
  map.push_back('{"ERRLOG_POP", RegsLogPop, RegsWo, 0, 32'h1, 0, 1});
  map.push_back('{"IRQ_STATUS", RegIrqStatus, RegsW1c, 0, 32'h1F, 0, 1});
  map.push_back('{"IRQ_MASK", RegIrqMask, RegsRw, 0, 32'h1F, 0, 0});
  map.push_back('{"IRQ_TEST", RegsIrqTest, RegsWo, 0, 32'h1F, 0, 1});
  map.push_back('{"AXI_RETRY_LIMIT", RegsAxiRetryLimit, RegsRw, 8, 32'hFF, 0, 0});
endfunction

// Decoded fields, as the header names them: shift and mask
function automatic void regs_fields(output string names[$], output int shifts[$],
                                    output logic [31:0] masks[$]);
  names = {"GEOMETRY0.CHANNELS", "GEOMETRY0.DIES", "GEOMETRY0.PLANES", "GEOMETRY0.VARIANT_C",
           "GEOMETRY1.PAGES", "GEOMETRY1.SUPERBLOCKS", "GEOMETRY2.PUA_WIDTH", "STATUS.READY",
           "STATUS.FORMAT_BUSY", "STATUS.QUIESCED", "STATUS.HOST_OPEN", "STATUS.FATAL",
           "ERASE_SPREAD.MIN",
           "ERASE_SPREAD.MAX", "WA_CTRL.BUSY", "WA_CTRL.VALID", "WA_CTRL.SATURATED",
           "TBL_CTRL.GO", "MAP_CTRL.APPLIED", "MAP_CTRL.GO", "DIR_CTRL.GO", "ERRLOG_KIND.KIND",
           "ERRLOG_KIND.DIE", "ERRLOG_KIND.PLANES", "ERRLOG_BLOCK.SUPERBLOCK",
           "ERRLOG_BLOCK.PAGE", "MAP.UNMAPPED", "MAP.LOST", "ID.VALUE", "ERRLOG.DEPTH",
           "WRITE_AMP.FRACTION_BITS", "GC_STATUS.ACTIVE", "TBL_CTRL.TABLE", "TBL_CTRL.WORD",
           "TBL.VALID_COUNT", "TBL.ERASE_COUNT", "TBL.RETIRED", "TBL.STATE", "SB.FREE",
           "SB.OPEN", "SB.CLOSED", "SB.VICTIM", "SB.ERASING", "SB.RETIRED",
           "DIR.ENTRIES_PER_PAGE", "ERR.PROGRAM_FAIL", "ERR.ERASE_FAIL", "ERR.GC_LOST",
           "ERR.HOST_UNCORRECTABLE", "ERR.MAP_READ", "ERR.MAP_WRITE",
           "ERRLOG_COUNT.COUNT", "ERRLOG_POP.POP", "IRQ.FORMAT_DONE", "IRQ.QUIESCE_DONE",
           "IRQ.ERASE_REFUSED", "IRQ.ERROR_LOGGED", "ERR.MAP_FATAL", "IRQ.FATAL",
           "AXI_RETRY_LIMIT.LIMIT", "AXI_RETRY_LIMIT.RESET"};
  shifts = {0, 8, 16, 24, 0, 16, 0, StatusReady, StatusFormatBusy, StatusQuiesced,
            StatusHostOpen, 4, 0, 16, 0, 1, 2, 31, 30, 31, 31, 0, 8, 16, 0, 16, 0, 0, 0, 0, 0,
            0, 0, 2, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 2, 3,
            0, 4, 0, 0};
  masks = {32'hFF, 32'hFF00, 32'hFF_0000, 32'h100_0000, 32'hFFFF, 32'hFFFF_0000, 32'hFF,
           32'h1 << StatusReady, 32'h1 << StatusFormatBusy, 32'h1 << StatusQuiesced,
           32'h1 << StatusHostOpen, 32'h10, 32'hFFFF, 32'hFFFF_0000, 32'h1, 32'h2, 32'h4,
           RegsGo, 32'h4000_0000, RegsGo, RegsGo, 32'hF, 32'hFF00, 32'hFF_0000, 32'hFFFF,
           32'hFFFF_0000, aqf_pkg::MapUnmapped, aqf_pkg::MapLost, 32'h4151_4601, 32'd16,
           32'd16, 32'h1, 32'h3, 32'h1C, 32'd0, 32'd1, 32'd2, 32'd3, 32'd0, 32'd1, 32'd2, 32'd3,
           32'd4, 32'd5, 32'd4096, 32'd1, 32'd2, 32'd3, 32'd5, 32'd6, 32'd7, 32'h1F, 32'h1,
           32'h1, 32'h2, 32'h4, 32'h8, 32'd8, 32'h10, 32'hFF, 32'd8};
endfunction

// Value read back after writing value to a RW register
function automatic logic [31:0] regs_expected_rw(regs_spec_t spec, logic [31:0] value);
  logic [31:0] field = value & spec.mask;
  if (spec.clamp && field > aqf_pkg::Superblocks) field = aqf_pkg::Superblocks;
  return field;
endfunction

function automatic bit regs_is_window_ctrl(logic [11:0] offset);
  return offset == RegTblCtrl || offset == RegMapCtrl;
endfunction

// APB helpers that check the error response
task automatic regs_read(logic [11:0] offset, output logic [31:0] value, input bit slverr_expected,
                         input string what);
  bit slverr;
  apb.apb_read(offset, value, slverr);
  if (slverr != slverr_expected)
    error($sformatf("%s: read of 0x%03h gave pslverr %0d", what, offset, slverr));
endtask

task automatic regs_write(logic [11:0] offset, logic [31:0] value, bit slverr_expected,
                          string what);
  apb.apb_write(offset, value);
  if (apb.last_slverr != slverr_expected)
    error($sformatf("%s: write of 0x%08h to 0x%03h gave pslverr %0d", what, value, offset,
                    apb.last_slverr));
endtask

task automatic regs_expect(logic [11:0] offset, logic [31:0] expected, string what);
  logic [31:0] value;
  regs_read(offset, value, 1'b0, what);
  if (value !== expected)
    error($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, offset, value, expected));
endtask

task automatic regs_read64(logic [11:0] offset, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  regs_read(offset, low, 1'b0, "64-bit counter");
  regs_read(offset + 12'h4, high, 1'b0, "64-bit counter");
  value = {high, low};
endtask

task automatic regs_wait_ready();
  logic [31:0] value;
  int polls = 0;
  do begin
    regs_read(RegStatus, value, 1'b0, "STATUS poll");
    polls++;
    if (!value[StatusReady]) wait_cycles(16);
  end while (!value[StatusReady] && polls < 20000);
  if (!value[StatusReady]) error("STATUS.READY never rose");
endtask

// Indirect accesses. A GO refused with pslverr is reported by the caller.
task automatic regs_table_access(int table_id, int index, int word, bit write,
                                 logic [31:0] wdata, output logic [31:0] rdata);
  logic [31:0] value;
  int polls = 0;
  regs_write(RegTblIndex, index, 1'b0, "TBL_INDEX");
  if (write) regs_write(RegTblData, wdata, 1'b0, "TBL_DATA");
  regs_write(RegTblCtrl, RegsGo | (32'(write) << 8) | (32'(word) << 2) | 32'(table_id), 1'b0,
             "TBL_CTRL.GO");
  do begin
    regs_read(RegTblCtrl, value, 1'b0, "TBL_CTRL poll");
    polls++;
  end while (value[31] && polls < 1000);
  if (value[31]) error($sformatf("TBL_CTRL.GO stuck, table %0d index %0d", table_id, index));
  regs_read(RegTblData, rdata, 1'b0, "TBL_DATA");
  if (write && rdata != wdata)
    error($sformatf("TBL_DATA reads 0x%08h after writing 0x%08h to table %0d index %0d", rdata,
                    wdata, table_id, index));
endtask

task automatic regs_map_access(longint lpn, logic [1:0] op, logic [31:0] data,
                               logic [31:0] expected, output logic [31:0] old_entry,
                               output bit applied);
  logic [31:0] value;
  int polls = 0;
  regs_write(RegMapLpn, 32'(lpn), 1'b0, "MAP_LPN");
  regs_write(RegMapData, data, 1'b0, "MAP_DATA");
  regs_write(RegMapExpected, expected, 1'b0, "MAP_EXPECTED");
  regs_write(RegMapCtrl, RegsGo | 32'(op), 1'b0, "MAP_CTRL.GO");
  do begin
    regs_read(RegMapCtrl, value, 1'b0, "MAP_CTRL poll");
    polls++;
  end while (value[31] && polls < 5000);
  if (value[31]) error($sformatf("MAP_CTRL.GO stuck for LPN 0x%0h", lpn));
  applied = value[30];
  regs_read(RegMapData, old_entry, 1'b0, "MAP_DATA");
endtask

task automatic regs_map_lookup(longint lpn, output logic [31:0] entry);
  bit applied;
  regs_map_access(lpn, 2'b00, 32'h0, 32'h0, entry, applied);
endtask

// Write amplification snapshot. BUSY must read 1 for the divide's 160
// cycles from the START, give or take the poll interval.
localparam int RegsWaBusyCycles = 160;
localparam int RegsWaSlack = 4;

task automatic regs_wa_snapshot(output logic [31:0] result, output logic [31:0] control,
                                output longint start_done);
  longint last_busy = -1;
  longint first_idle = -1;
  int polls = 0;
  regs_write(RegsWaCtrl, 32'h1, 1'b0, "WA_CTRL.START");
  start_done = apb.last_done_cycle;

  // START clears VALID and SATURATED, and WRITE_AMP reads 0 until VALID
  regs_read(RegsWaCtrl, control, 1'b0, "WA_CTRL after START");
  regs_read(RegsWriteAmp, result, 1'b0, "WRITE_AMP during the divide");
  if (control[2:1] != 2'b00 || result != 0)
    error($sformatf("WA_CTRL 0x%0h and WRITE_AMP 0x%08h right after START", control, result));
  if (control[0]) last_busy = apb.last_done_cycle;
  do begin
    regs_read(RegsWaCtrl, control, 1'b0, "WA_CTRL poll");
    polls++;
    if (control[0]) last_busy = apb.last_done_cycle;
    else first_idle = apb.last_done_cycle;
  end while (control[0] && polls < 1000);
  if (control[0] || !control[1])
    error($sformatf("WA_CTRL 0x%0h after %0d polls, expected VALID and not BUSY", control,
                    polls));
  if (last_busy < 0 || first_idle - start_done < RegsWaBusyCycles - RegsWaSlack ||
      last_busy - start_done > RegsWaBusyCycles + RegsWaSlack)
    error($sformatf("WA_CTRL.BUSY last seen %0d and clear at %0d cycles after START, expected %0d",
                    last_busy < 0 ? -1 : last_busy - start_done, first_idle - start_done,
                    RegsWaBusyCycles));
  regs_read(RegsWriteAmp, result, 1'b0, "WRITE_AMP");
endtask

// Units of passed programs in the NAND model's log, split by kind
typedef struct {
  longint unsigned total;
  longint unsigned data;
  longint unsigned pad;
  longint unsigned summary;
} regs_nand_units_t;

function automatic regs_nand_units_t regs_nand_units(longint up_to_cycle);
  regs_nand_units_t units = '{0, 0, 0, 0};
  foreach (aqf_tb_pkg::flash.log[i]) begin
    aqf_tb_pkg::aqf_flash_op op = aqf_tb_pkg::flash.log[i];
    if (op.op != aqf_pkg::FlashProgram || op.status != aqf_pkg::FlashPass) continue;
    if (op.complete_cycle == 0 || op.complete_cycle > up_to_cycle) continue;
    units.total += longint'(op.count);
    foreach (op.beats[b]) begin
      if (op.page == aqf_pkg::SummaryPage) units.summary++;
      else if (op.beats[b].lpn == 32'hFFFF_FFFF) units.pad++;
      else units.data++;
    end
  end
  return units;
endfunction

// A second START during a divide starts it again, with the counts of the
// second START. Called with the counters at rest.
task automatic regs_wa_restart_check();
  logic [31:0] value;
  logic [31:0] control;
  logic [32:0] expected;
  longint second_start;
  longint first_idle = -1;
  regs_nand_units_t logged;
  int polls = 0;
  regs_write(RegsWaCtrl, 32'h1, 1'b0, "WA_CTRL.START");
  wait_cycles(60);
  regs_write(RegsWaCtrl, 32'h1, 1'b0, "WA_CTRL.START again");
  second_start = apb.last_done_cycle;
  do begin
    regs_read(RegsWaCtrl, control, 1'b0, "WA_CTRL poll");
    polls++;
  end while (control[0] && polls < 1000);
  first_idle = apb.last_done_cycle;
  if (control[0]) error("WA_CTRL.BUSY stuck after a restarting START");
  if (first_idle - second_start < RegsWaBusyCycles - RegsWaSlack)
    error($sformatf("WA_CTRL.BUSY cleared %0d cycles after a restarting START",
                    first_idle - second_start));
  logged = regs_nand_units(cycle);
  expected = aqf_ref_pkg::aqf_ref_model::write_amp(logged.total, ref_model.write_units);
  regs_read(RegsWriteAmp, value, 1'b0, "WRITE_AMP");
  if (value != expected[31:0] || control[2] != expected[32] || !control[1])
    error($sformatf("restarted divide: WRITE_AMP 0x%08h WA_CTRL 0x%0h, the model gives 0x%08h",
                    value, control, expected[31:0]));
endtask

// Every register against its reset value, read-only and unmapped offsets
task automatic test_regs_reset_values();
  regs_spec_t map[$];
  bit mapped[int];
  logic [31:0] value;
  int unmapped = 0;
  int polls;

  // This write's setup phase is sampled before the synchronizer releases,
  // so it waits until the release and then takes effect. The next transfer
  // sees the sweep.
  regs_write(RegGcStart, 32'd9, 1'b0, "GC_START with its setup in reset");
  regs_expect(RegGcStart, 32'd9, "GC_START written across the reset");
  regs_write(RegGcStart, 32'd8, 1'b0, "GC_START back to its reset value");
  regs_expect(RegId, 32'h4151_4601, "ID in the first cycles");
  regs_expect(RegStatus, 32'h0, "STATUS during the sweep");
  regs_wait_ready();

  regs_spec(map);
  foreach (map[i]) begin
    mapped[int'(map[i].offset)] = 1'b1;
    if (map[i].access == RegsUnmapped) begin
      regs_read(map[i].offset, value, 1'b1, map[i].name);
      regs_write(map[i].offset, 32'h1, 1'b1, map[i].name);
      continue;
    end
    regs_expect(map[i].offset, map[i].reset, {map[i].name, " reset value"});
  end

  // Read-only registers refuse writes and keep their value
  foreach (map[i]) begin
    if (map[i].access != RegsRo) continue;
    regs_write(map[i].offset, ~map[i].reset, 1'b1, {map[i].name, " write"});
    regs_write(map[i].offset, 32'hFFFF_FFFF, 1'b1, {map[i].name, " write"});
    regs_expect(map[i].offset, map[i].reset, {map[i].name, " after writes"});
  end

  // Every other word offset, and unaligned offsets of mapped registers
  for (int offset = 0; offset < 4096; offset += 4) begin
    if (mapped.exists(offset)) continue;
    regs_read(12'(offset), value, 1'b1, "unmapped offset");
    if (value != 0) error($sformatf("unmapped offset 0x%03h reads 0x%08h", offset, value));
    regs_write(12'(offset), 32'hFFFF_FFFF, 1'b1, "unmapped offset");
    unmapped++;
  end
  foreach (map[i]) begin
    if (i % 4 != 0) continue;
    for (int byte_offset = 1; byte_offset < 4; byte_offset++) begin
      regs_read(map[i].offset + 12'(byte_offset), value, 1'b1, "unaligned offset");
      regs_write(map[i].offset + 12'(byte_offset), 32'h0, 1'b1, "unaligned offset");
    end
  end

  // Nothing above changed a register
  foreach (map[i])
    if (map[i].access != RegsUnmapped)
      regs_expect(map[i].offset, map[i].reset, {map[i].name, " at the end"});
  $display("regs_reset_values: %0d registers, %0d unmapped word offsets", map.size(), unmapped);

  // A FORMAT written while a format runs is ignored, and ERASE keeps the
  // running format's choice, so every block is erased exactly once. A short
  // tBERS keeps the format brief.
  aqf_tb_pkg::flash.set_timing(aqf_tb_pkg::flash.t_read, aqf_tb_pkg::flash.t_program, 500,
                               aqf_tb_pkg::flash.t_suspend, aqf_tb_pkg::flash.t_transfer);
  regs_write(RegCmd, 32'h3, 1'b0, "CMD.FORMAT with ERASE");
  regs_expect(RegCmd, 32'h3, "CMD while the format runs");
  regs_write(RegCmd, 32'h1, 1'b0, "CMD.FORMAT while a format runs");
  regs_expect(RegCmd, 32'h3, "CMD after a FORMAT during a format");
  polls = 0;
  do begin
    wait_cycles(64);
    regs_read(RegStatus, value, 1'b0, "STATUS");
    polls++;
  end while (value[StatusFormatBusy] && polls < 4000);
  if (value[StatusFormatBusy]) error("STATUS.FORMAT_BUSY never cleared");
  regs_expect(RegCmd, 32'h2, "CMD after the format");
  wait_cycles(2000);
  regs_read(RegStatus, value, 1'b0, "STATUS");
  if (value[StatusFormatBusy]) error("a second format ran");
  for (int sb = 0; sb < aqf_pkg::Superblocks; sb++)
    for (int die = 0; die < aqf_pkg::Dies; die++)
      for (int plane = 0; plane < aqf_pkg::Planes; plane++)
        if (aqf_tb_pkg::flash.erase_count(die, plane, sb) != 1)
          error($sformatf("block of superblock %0d die %0d plane %0d erased %0d times", sb, die,
                          plane, aqf_tb_pkg::flash.erase_count(die, plane, sb)));
endtask

// Patterns written to every RW register and read back
task automatic regs_rw_patterns(regs_spec_t map[$], string what);
  logic [31:0] patterns[$];
  patterns = {32'hFFFF_FFFF, 32'h0, 32'hAAAA_AAAA, 32'h5555_5555, 32'h0000_FFFF, 32'hFFFF_0000,
              32'h0000_0021, 32'h0000_0020};
  repeat (8) patterns.push_back($urandom());
  for (int bit_index = 0; bit_index < 32; bit_index++) patterns.push_back(32'h1 << bit_index);

  foreach (map[i]) begin
    if (map[i].access != RegsRw || map[i].special) continue;
    foreach (patterns[p]) begin
      logic [31:0] written = patterns[p];
      if (regs_is_window_ctrl(map[i].offset)) written = written & ~RegsGo;
      regs_write(map[i].offset, written, 1'b0, map[i].name);
      regs_expect(map[i].offset, regs_expected_rw(map[i], written),
                  $sformatf("%s %s pattern 0x%08h", what, map[i].name, written));
    end
    regs_write(map[i].offset, map[i].reset, 1'b0, map[i].name);
    regs_expect(map[i].offset, map[i].reset, {what, " ", map[i].name, " restored"});
  end
endtask

task automatic regs_seq_next_check(string what);
  logic [31:0] high = $urandom_range(1, 16'hFFFF);
  logic [31:0] low = $urandom();

  // SEQ_NEXT_HI only stages its value until SEQ_NEXT_LO is written
  regs_write(RegSeqNextHi, high, 1'b0, "SEQ_NEXT_HI");
  regs_expect(RegSeqNextHi, 32'h0, {what, " SEQ_NEXT_HI staged"});
  regs_expect(RegSeqNextLo, 32'h1, {what, " SEQ_NEXT_LO before the load"});
  regs_write(RegSeqNextLo, low, 1'b0, "SEQ_NEXT_LO");
  regs_expect(RegSeqNextLo, low, {what, " SEQ_NEXT_LO loaded"});
  regs_expect(RegSeqNextHi, high, {what, " SEQ_NEXT_HI loaded"});
  regs_write(RegSeqNextHi, 32'hFFFF_FFFF, 1'b0, "SEQ_NEXT_HI");
  regs_write(RegSeqNextLo, 32'hFFFF_FFFF, 1'b0, "SEQ_NEXT_LO");
  regs_expect(RegSeqNextHi, 32'hFFFF, {what, " SEQ_NEXT_HI width"});
  regs_expect(RegSeqNextLo, 32'hFFFF_FFFF, {what, " SEQ_NEXT_LO width"});

  // Back to 1 for the traffic that follows
  regs_write(RegSeqNextHi, 32'h0, 1'b0, "SEQ_NEXT_HI");
  regs_write(RegSeqNextLo, 32'h1, 1'b0, "SEQ_NEXT_LO");
  regs_expect(RegSeqNextLo, 32'h1, {what, " SEQ_NEXT_LO restored"});
  regs_expect(RegSeqNextHi, 32'h0, {what, " SEQ_NEXT_HI restored"});
endtask

task automatic test_regs_rw();
  regs_spec_t map[$];
  regs_spec(map);
  regs_wait_ready();
  regs_rw_patterns(map, "rw");
  regs_seq_next_check("rw");

  // The restored defaults still run a drive
  ref_start("small");
  ref_bring_up(1'b1);
  random_traffic(200, 0, 2048);
  check_invariants(2048);
  ref_finish();
endtask

// Unit counts and write amplification against the reference model and the
// NAND model's log, and the victim's credit values during GC
task automatic regs_counters_midway(ref longint unsigned last_host);
  longint unsigned host_units;
  longint unsigned nand_units;
  logic [31:0] hot;
  logic [31:0] cold;
  logic [31:0] gc;
  longint done_units;
  longint done_hot;
  longint done_cold;
  longint start_cycle;
  regs_nand_units_t low;
  regs_nand_units_t high;
  logic [31:0] wa;
  logic [31:0] control;
  logic [32:0] wa_low;
  logic [32:0] wa_high;
  longint start_done;
  longint nand_low;

  // Completed writes are placed, so they bound the counts from below. The
  // counters may lag a placement by three cycles, so the bound is taken
  // three cycles ahead of the reads.
  done_units = ref_model.completed_write_units;
  done_hot = ref_model.completed_stream_units[aqf_ref_pkg::aqf_ref_model::StreamHot];
  done_cold = ref_model.completed_stream_units[aqf_ref_pkg::aqf_ref_model::StreamCold];
  wait_cycles(3);
  start_cycle = cycle;
  low = regs_nand_units(start_cycle - 3);
  regs_read64(RegHostUnitsLo, host_units);
  regs_read(RegStreamUnits, hot, 1'b0, "STREAM_UNITS_HOT");
  regs_read(RegStreamUnits + 12'h4, cold, 1'b0, "STREAM_UNITS_COLD");
  regs_read(RegStreamUnits + 12'h8, gc, 1'b0, "STREAM_UNITS_GC");
  regs_read64(RegNandUnitsLo, nand_units);
  high = regs_nand_units(cycle);

  if (host_units < last_host || host_units < done_units || host_units > ref_model.write_units)
    error($sformatf("HOST_UNITS %0d outside [%0d, %0d], last read %0d", host_units, done_units,
                    ref_model.write_units, last_host));
  if (longint'(hot) < done_hot ||
      longint'(hot) > ref_model.stream_units[aqf_ref_pkg::aqf_ref_model::StreamHot])
    error($sformatf("STREAM_UNITS_HOT %0d outside the model's [%0d, %0d]", hot, done_hot,
                    ref_model.stream_units[aqf_ref_pkg::aqf_ref_model::StreamHot]));
  if (longint'(cold) < done_cold ||
      longint'(cold) > ref_model.stream_units[aqf_ref_pkg::aqf_ref_model::StreamCold])
    error($sformatf("STREAM_UNITS_COLD %0d outside the model's [%0d, %0d]", cold, done_cold,
                    ref_model.stream_units[aqf_ref_pkg::aqf_ref_model::StreamCold]));

  // GC units placed include those in passed programs that no host write
  // can account for
  if (longint'(gc) < longint'(low.data) - ref_model.write_units)
    error($sformatf("STREAM_UNITS_GC %0d, but passed programs hold %0d data units for %0d host",
                    gc, low.data, ref_model.write_units));
  if (nand_units < low.total || nand_units > high.total)
    error($sformatf("NAND_UNITS %0d outside the NAND log's [%0d, %0d]", nand_units, low.total,
                    high.total));
  last_host = host_units;

  // The snapshot's N and H lie between the model's bounds at the START
  done_units = ref_model.completed_write_units;
  wait_cycles(3);
  low = regs_nand_units(cycle - 3);
  nand_low = longint'(low.total);
  regs_wa_snapshot(wa, control, start_done);
  wa_low = aqf_ref_pkg::aqf_ref_model::write_amp(longint'(nand_low), ref_model.write_units);
  high = regs_nand_units(start_done);
  wa_high = aqf_ref_pkg::aqf_ref_model::write_amp(high.total, done_units);
  if (wa < wa_low[31:0] || wa > wa_high[31:0])
    error($sformatf("WRITE_AMP 0x%08h outside the model's [0x%08h, 0x%08h]", wa, wa_low[31:0],
                    wa_high[31:0]));
  if ((wa_low[32] && !control[2]) || (!wa_high[32] && control[2]))
    error($sformatf("WA_CTRL 0x%0h, the model saturates %0d to %0d", control, wa_low[32],
                    wa_high[32]));
endtask

task automatic regs_counters_exact(string what);
  longint unsigned host_units;
  longint unsigned nand_units;
  longint unsigned nand_again;
  logic [31:0] value;
  logic [31:0] control;
  logic [31:0] hot;
  logic [31:0] cold;
  logic [31:0] gc;
  logic [31:0] map_units;
  logic [32:0] expected_wa;
  longint start_done;
  regs_nand_units_t logged;
  int polls = 0;

  // GC may still relocate after the quiesce, so wait until it stops and any
  // partly filled program has been padded
  do begin
    regs_read(RegsGcStatus, value, 1'b0, "GC_STATUS");
    if (value[0]) wait_cycles(500);
    polls++;
  end while (value[0] && polls < 400);
  if (value[0]) error({what, ": GC still active"});
  wait_cycles(3 * aqf_pkg::DefaultPadTimeout);

  regs_read64(RegNandUnitsLo, nand_units);
  logged = regs_nand_units(cycle);
  regs_read64(RegHostUnitsLo, host_units);
  regs_read(RegStreamUnits, hot, 1'b0, "STREAM_UNITS");
  regs_read(RegStreamUnits + 12'h4, cold, 1'b0, "STREAM_UNITS");
  regs_read(RegStreamUnits + 12'h8, gc, 1'b0, "STREAM_UNITS");
  regs_read(RegStreamUnits + 12'hC, map_units, 1'b0, "STREAM_UNITS");
  regs_read64(RegNandUnitsLo, nand_again);
  if (nand_again != nand_units) error({what, ": NAND_UNITS moved while being checked"});

  if (host_units != ref_model.write_units)
    error($sformatf("%s: HOST_UNITS %0d, the model has %0d", what, host_units,
                    ref_model.write_units));
  if (longint'(hot) != ref_model.stream_units[aqf_ref_pkg::aqf_ref_model::StreamHot] ||
      longint'(cold) != ref_model.stream_units[aqf_ref_pkg::aqf_ref_model::StreamCold])
    error($sformatf("%s: STREAM_UNITS hot %0d cold %0d, the model has %0d and %0d", what, hot,
                    cold, ref_model.stream_units[aqf_ref_pkg::aqf_ref_model::StreamHot],
                    ref_model.stream_units[aqf_ref_pkg::aqf_ref_model::StreamCold]));
  if (longint'(gc) != longint'(logged.data) - ref_model.write_units)
    error($sformatf("%s: STREAM_UNITS GC %0d, NAND log has %0d data units for %0d host units",
                    what, gc, logged.data, ref_model.write_units));
  if (map_units != 0) error($sformatf("%s: STREAM_UNITS map %0d in /D", what, map_units));
  if (nand_units != logged.total)
    error($sformatf("%s: NAND_UNITS %0d, NAND log %0d (%0d data, %0d pad, %0d summary)", what,
                    nand_units, logged.total, logged.data, logged.pad, logged.summary));

  regs_wa_snapshot(value, control, start_done);
  expected_wa = aqf_ref_pkg::aqf_ref_model::write_amp(logged.total, ref_model.write_units);
  if (value != expected_wa[31:0] || control[2] != expected_wa[32])
    error($sformatf("%s: WRITE_AMP 0x%08h (WA_CTRL 0x%0h), the model gives 0x%08h", what, value,
                    control, expected_wa[31:0]));
  $display("%s: host %0d (hot %0d, cold %0d), GC %0d, NAND %0d (pad %0d, summary %0d), WA %0.4f",
           what, host_units, hot, cold, gc, nand_units, logged.pad, logged.summary,
           real'(value) / 65536.0);
endtask

// Closed superblocks as the NAND model sees them: the summary page of
// every block has been programmed since the block's last erase
function automatic void regs_closed_superblocks(output bit closed[int]);
  closed.delete();
  for (int sb = 0; sb < aqf_pkg::Superblocks; sb++) begin
    bit full = 1'b1;
    for (int die = 0; die < aqf_pkg::Dies; die++)
      for (int plane = 0; plane < aqf_pkg::Planes; plane++)
        if (aqf_tb_pkg::flash.next_page(die, plane, sb) != aqf_pkg::PagesPerBlock) full = 1'b0;
    closed[sb] = full;
  end
endfunction

function automatic int regs_flash_ops_open();
  int open = 0;
  foreach (aqf_tb_pkg::flash.log[i]) if (aqf_tb_pkg::flash.log[i].complete_cycle == 0) open++;
  return open;
endfunction

function automatic int regs_erases_done_since(longint since);
  int done = 0;
  foreach (aqf_tb_pkg::flash.log[i])
    if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashErase &&
        aqf_tb_pkg::flash.log[i].issue_cycle > since &&
        aqf_tb_pkg::flash.log[i].complete_cycle != 0)
      done++;
  return done;
endfunction

// Superblock states (table 3) of a quiesced drive against the NAND model:
// closed when every summary page is programmed, open when some page is
// programmed, and free or open when nothing is
localparam int RegsSbFree = 0;
localparam int RegsSbOpen = 1;
localparam int RegsSbClosed = 2;

task automatic regs_check_states(bit closed[int], int round);
  logic [31:0] state;
  for (int sb = 0; sb < aqf_pkg::Superblocks; sb++) begin
    bit written = 1'b0;
    for (int die = 0; die < aqf_pkg::Dies; die++)
      for (int plane = 0; plane < aqf_pkg::Planes; plane++)
        if (aqf_tb_pkg::flash.next_page(die, plane, sb) != 0) written = 1'b1;
    regs_table_access(3, sb, 0, 1'b0, 0, state);
    if (closed[sb] ? state != RegsSbClosed :
        written ? state != RegsSbOpen : (state != RegsSbFree && state != RegsSbOpen))
      error($sformatf("credit round %0d: superblock %0d state %0d, the NAND model shows it %s",
                      round, sb, state, closed[sb] ? "closed" : written ? "open" : "unwritten"));
  end
endtask

// One greedy victim taken from a quiesced drive. The valid counts come from
// the map that check_invariants has just matched against the model. The
// balance is sampled while the first victim is collected and bounded by the
// GC and host unit counters read around it, with host writes sent during
// the collection when with_writes is set.
task automatic regs_credit_round(int round, longint lpn_count, bit with_writes,
                                 output bit reached);
  int valid[int];
  bit closed[int];
  int expected_valid;
  int expected_units;
  longint trigger_cycle;
  longint balance;
  longint balance_low;
  longint balance_high;
  longint balance_top;
  longint gc_low;
  longint gc_high;
  longint host_low;
  longint host_high;
  logic [31:0] value;
  logic [31:0] gc_quiesced;
  logic [31:0] host_quiesced;
  logic [31:0] gc_before;
  logic [31:0] gc_after;
  logic [31:0] host_before;
  logic [31:0] host_after;
  logic [31:0] valid_first;
  logic [31:0] valid_now;
  logic [31:0] units;
  logic [31:0] credit_low;
  logic [31:0] credit_high;
  int polls = 0;
  int waited = 0;
  int samples = 0;
  int paid_samples = 0;
  int host_samples = 0;

  reached = 1'b0;
  check_invariants(lpn_count);
  regs_read(RegsGcStatus, value, 1'b0, "GC_STATUS");
  if (value[0]) error($sformatf("credit round %0d: GC_STATUS collecting while quiesced", round));

  // A collected victim's erase may still wait at its die, so let the NAND
  // model go idle before the closed set is taken
  while (regs_flash_ops_open() != 0 && waited < 200000) begin
    wait_cycles(100);
    waited += 100;
  end
  wait_cycles(3 * aqf_tb_pkg::flash.t_erase);
  if (regs_flash_ops_open() != 0)
    error($sformatf("credit round %0d: NAND operations still open while quiesced", round));

  for (longint unsigned lpn = 0; lpn < lpn_count; lpn++) begin
    aqf_pkg::map_entry_t entry = dram.read_word(40'(4 * lpn));
    if (aqf_pkg::entry_is_pua(entry)) begin
      int sb = int'(aqf_pkg::entry_to_pua(entry).superblock);
      valid[sb] = valid.exists(sb) ? valid[sb] + 1 : 1;
    end
  end
  regs_closed_superblocks(closed);
  regs_check_states(closed, round);
  expected_valid = aqf_ref_pkg::aqf_ref_model::greedy_victim_valid(valid, closed);
  expected_units = aqf_ref_pkg::aqf_ref_model::victim_units(aqf_pkg::Dies * aqf_pkg::Planes);
  if (expected_valid < 0) begin
    error($sformatf("credit round %0d: no closed superblock to collect", round));
    return;
  end
  regs_read(RegStreamUnits + 12'h8, gc_quiesced, 1'b0, "STREAM_UNITS_GC");
  regs_read(RegHostUnitsLo, host_quiesced, 1'b0, "HOST_UNITS_LO");
  regs_read(RegFreeCount, value, 1'b0, "FREE_COUNT");
  $display("credit round %0d: %0d free superblocks, %0d closed", round, value,
           closed.sum() with (int'(item)));

  // Watermarks that keep GC running, then a read ends the quiesced state
  regs_write(RegGcStart, aqf_pkg::Superblocks, 1'b0, "GC_START");
  regs_write(RegGcStop, aqf_pkg::Superblocks, 1'b0, "GC_STOP");
  trigger_cycle = cycle;
  send_op(aqf_pkg::HostRead, 0, 1);
  do begin
    regs_read(RegsGcStatus, value, 1'b0, "GC_STATUS");
    polls++;
  end while (!value[0] && polls < 5000);

  // The victim is latched shortly after GC_STATUS rises, and the first one
  // takes far longer than 40 cycles to collect
  if (value[0]) begin
    wait_cycles(40);
    regs_read(RegsGcVictimValid, valid_first, 1'b0, "GC_VICTIM_VALID");
    regs_read(RegsGcVictimUnits, units, 1'b0, "GC_VICTIM_UNITS");
  end
  while (value[0] && samples < 40) begin
    if (with_writes && samples == 2)
      for (int i = 0; i < 4; i++) send_op(aqf_pkg::HostWrite, 64 * i, i + 1);
    regs_read(RegStreamUnits + 12'h8, gc_before, 1'b0, "STREAM_UNITS_GC");
    regs_read(RegHostUnitsLo, host_before, 1'b0, "HOST_UNITS_LO");
    // LO, then HI, which returns the half captured with LO
    regs_read(RegsGcCreditLo, credit_low, 1'b0, "GC_CREDIT_LO");
    regs_read(RegsGcCreditHi, credit_high, 1'b0, "GC_CREDIT_HI");
    regs_read(RegStreamUnits + 12'h8, gc_after, 1'b0, "STREAM_UNITS_GC");
    regs_read(RegHostUnitsLo, host_after, 1'b0, "HOST_UNITS_LO");
    regs_read(RegsGcVictimValid, valid_now, 1'b0, "GC_VICTIM_VALID");
    regs_read(RegsGcStatus, value, 1'b0, "GC_STATUS");
    if (!value[0] || valid_now != valid_first || regs_erases_done_since(trigger_cycle) != 0)
      break;

    // Pulses reach the balance two cycles after they happen and the
    // counters within three, and the reads are at least two cycles apart.
    // The balance never rises above 64 G. Once it has been held there, it
    // is at least 64 G less V for each host unit since.
    balance = longint'({credit_high, credit_low});
    gc_low = longint'(gc_before) - longint'(gc_quiesced);
    gc_high = longint'(gc_after) - longint'(gc_quiesced);
    host_low = longint'(host_before) - longint'(host_quiesced);
    host_high = longint'(host_after) - longint'(host_quiesced);
    balance_top = 64 * aqf_ref_pkg::aqf_ref_model::credit_gain(expected_valid, expected_units);
    balance_low = aqf_ref_pkg::aqf_ref_model::credit_balance(expected_valid, expected_units,
                                                             gc_low, host_high);
    if (balance_top - longint'(expected_valid) * host_high < balance_low)
      balance_low = balance_top - longint'(expected_valid) * host_high;
    balance_high = aqf_ref_pkg::aqf_ref_model::credit_balance(expected_valid, expected_units,
                                                              gc_high, host_low);
    if (balance_top < balance_high) balance_high = balance_top;
    if (balance < balance_low || balance > balance_high)
      error({$sformatf("credit round %0d: balance %0d outside the model's [%0d, %0d] for ",
                       round, balance, balance_low, balance_high),
             $sformatf("%0d to %0d GC units and %0d to %0d host units", gc_low, gc_high,
                       host_low, host_high)});
    samples++;
    if (gc_low > 0) paid_samples++;
    if (host_low > 0) host_samples++;
    wait_cycles(150);
  end
  regs_write(RegGcStart, 8, 1'b0, "GC_START");
  regs_write(RegGcStop, 12, 1'b0, "GC_STOP");

  $display("credit round %0d: V %0d U %0d, model V %0d U %0d, last balance %0d", round,
           valid_first, units, expected_valid, expected_units, balance);
  $display("credit round %0d: %0d balance samples, %0d after GC units, %0d after host units",
           round, samples, paid_samples, host_samples);
  reached = samples > 0 && (expected_valid == 0 || paid_samples > 0) &&
            (!with_writes || host_samples > 0);
  if (!reached) begin
    error($sformatf("credit round %0d: the first victim was not sampled as needed", round));
    return;
  end
  if (int'(valid_first) != expected_valid)
    error($sformatf("credit round %0d: GC_VICTIM_VALID %0d, the greedy victim has %0d", round,
                    valid_first, expected_valid));
  if (int'(units) != expected_units)
    error($sformatf("credit round %0d: GC_VICTIM_UNITS %0d, expected %0d", round, units,
                    expected_units));
endtask

task automatic test_regs_counters();
  int cold_length = 6;
  longint unsigned last_host = 0;
  logic [31:0] value;
  logic [31:0] control;
  logic [31:0] victim_valid;
  logic [31:0] victim_units;
  longint start_done;
  bit reached;
  int gc_seen = 0;

  // Counters at 0 give a saturated write amplification
  regs_wait_ready();
  regs_wa_snapshot(value, control, start_done);
  if (value != 32'hFFFF_FFFF || !control[2])
    error($sformatf("WRITE_AMP 0x%08h WA_CTRL 0x%0h with no host units", value, control));

  ref_start("small");
  regs_write(RegColdLength, cold_length, 1'b0, "COLD_LENGTH");
  ref_model.set_cold_length(cold_length);
  ref_bring_up(1'b1);

  // Writes over most of the drive. The watermarks are raised by four for
  // the traffic, so GC runs while the counters are checked.
  regs_write(RegGcStart, 12, 1'b0, "GC_START");
  regs_write(RegGcStop, 16, 1'b0, "GC_STOP");
  for (int i = 0; i < 1800; i++) begin
    int length = random_length();
    longint lpn = $urandom_range(0, 9000 - length);
    if ($urandom_range(0, 99) < 15) send_op(aqf_pkg::HostRead, lpn, length);
    else send_op(aqf_pkg::HostWrite, lpn, length);
    if (i % 100 == 50) regs_counters_midway(last_host);

    // A bound on the victim only. The model's check is in the credit
    // rounds below.
    regs_read(RegsGcStatus, value, 1'b0, "GC_STATUS");
    if (value[0]) begin
      gc_seen++;
      regs_read(RegsGcVictimValid, victim_valid, 1'b0, "GC_VICTIM_VALID");
      regs_read(RegsGcVictimUnits, victim_units, 1'b0, "GC_VICTIM_UNITS");
      if (victim_valid > victim_units || victim_units > aqf_pkg::DataUnitsPerSuperblock)
        error($sformatf("victim V %0d U %0d, at most %0d data units", victim_valid,
                        victim_units, aqf_pkg::DataUnitsPerSuperblock));
    end
  end
  send_op(aqf_pkg::HostFlush, 0, 1);
  ref_drain();
  regs_write(RegGcStart, 8, 1'b0, "GC_START");
  regs_write(RegGcStop, 12, 1'b0, "GC_STOP");
  regs_read(RegStreamUnits + 12'h8, value, 1'b0, "STREAM_UNITS_GC");
  $display("regs_counters: GC seen collecting at %0d polls, %0d GC units", gc_seen, value);
  if (value == 0) error("GC placed no unit during the counted traffic");

  check_invariants(9000);
  regs_counters_exact("counters");

  // Two victims taken on purpose, each checked against the model, the
  // second with host writes paced during its collection
  for (int round = 0; round < 2; round++) regs_credit_round(round, 9000, round == 1, reached);

  check_invariants(9000);
  regs_counters_exact("after the credit rounds");
  regs_expect(RegsGcLostUnits, 0, "GC_LOST_UNITS");
  regs_wa_restart_check();
  ref_finish();
endtask

// Interrupts: raised, masked and cleared
task automatic regs_irq_expect(logic [4:0] status, string what);
  regs_expect(RegIrqStatus, 32'(status), what);
  wait_cycles(1);
endtask

task automatic regs_irq_pin(bit expected, string what);
  @(negedge clk);
  if (irq !== expected) error($sformatf("%s: irq_o is %0d", what, irq));
endtask

task automatic test_regs_irq();
  logic [31:0] value;

  ref_start("small");
  regs_wait_ready();
  regs_irq_pin(1'b0, "after reset");

  // Each bit through IRQ_TEST, masked and unmasked
  for (int b = 0; b < RegsIrqs; b++) begin
    regs_write(RegIrqMask, 32'h0, 1'b0, "IRQ_MASK");
    regs_write(RegsIrqTest, 32'h1 << b, 1'b0, "IRQ_TEST");
    regs_irq_expect(5'(1 << b), $sformatf("IRQ_TEST bit %0d", b));
    regs_irq_pin(1'b0, $sformatf("bit %0d masked", b));
    regs_write(RegIrqMask, ~(32'h1 << b) & 32'h1F, 1'b0, "IRQ_MASK");
    regs_irq_pin(1'b0, $sformatf("bit %0d, other bits unmasked", b));
    regs_write(RegIrqMask, 32'h1 << b, 1'b0, "IRQ_MASK");
    regs_irq_pin(1'b1, $sformatf("bit %0d unmasked", b));
    regs_write(RegIrqStatus, ~(32'h1 << b), 1'b0, "IRQ_STATUS other bits");
    regs_irq_expect(5'(1 << b), $sformatf("bit %0d after clearing the others", b));
    regs_write(RegIrqStatus, 32'h1 << b, 1'b0, "IRQ_STATUS");
    regs_irq_expect(4'h0, $sformatf("bit %0d cleared", b));
    regs_irq_pin(1'b0, $sformatf("bit %0d cleared", b));
  end
  regs_expect(RegEraseRefused, 0, "ERASE_REFUSED after IRQ_TEST");

  // Format done, masked and then unmasked
  regs_write(RegIrqMask, 32'hE, 1'b0, "IRQ_MASK");
  ref_bring_up(1'b1);
  wait_cycles(4);
  regs_irq_expect(4'b0001, "format done");
  regs_irq_pin(1'b0, "format done masked");
  regs_write(RegIrqMask, 32'hF, 1'b0, "IRQ_MASK");
  regs_irq_pin(1'b1, "format done unmasked");
  regs_write(RegIrqStatus, 32'h1, 1'b0, "IRQ_STATUS");
  regs_irq_expect(4'b0000, "format done cleared");
  regs_irq_pin(1'b0, "format done cleared");

  // Quiesce done after traffic, with error logged still set from IRQ_TEST
  regs_write(RegsIrqTest, 32'h8, 1'b0, "IRQ_TEST");
  regs_write(RegIrqMask, 32'h2, 1'b0, "IRQ_MASK");
  regs_irq_pin(1'b0, "error logged masked");
  random_traffic(150, 0, 2048);
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(2048);
  regs_read(RegIrqStatus, value, 1'b0, "IRQ_STATUS");
  if (value[3:0] != 4'b1010) error($sformatf("IRQ_STATUS 0x%0h after the quiesce", value));
  regs_irq_pin(1'b1, "quiesce done");
  regs_write(RegIrqStatus, 32'h2, 1'b0, "IRQ_STATUS");
  regs_irq_pin(1'b0, "quiesce done cleared");
  regs_irq_expect(4'b1000, "error logged left");
  regs_write(RegIrqStatus, 32'h8, 1'b0, "IRQ_STATUS");
  regs_irq_expect(4'b0000, "all cleared");
  regs_expect(RegEraseRefused, 0, "ERASE_REFUSED");
  ref_finish();
endtask

// Erase fails of the format fill the error log past its depth. Each failed
// erase in the NAND model's log is one record.
task automatic test_regs_errlog();
  int failed_superblocks = 20;
  int failed_erases = 0;
  int records = 0;
  int expected_records;
  bit seen[int];
  longint fail_cycle[int];
  longint last_cycle = 0;
  logic [31:0] value;
  logic [31:0] kind;

  ref_start("small");
  regs_wait_ready();
  for (int sb = 1; sb <= failed_superblocks; sb++)
    aqf_tb_pkg::flash.inject_erase_fail(sb % aqf_pkg::Dies, sb, aqf_pkg::plane_mask_t'(1));
  regs_write(RegIrqMask, 32'h8, 1'b0, "IRQ_MASK");
  ref_bring_up(1'b1);
  wait_cycles(10);

  foreach (aqf_tb_pkg::flash.log[i])
    if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashErase &&
        aqf_tb_pkg::flash.log[i].status == aqf_pkg::FlashEraseFail) begin
      failed_erases++;
      fail_cycle[aqf_tb_pkg::flash.log[i].block] = aqf_tb_pkg::flash.log[i].complete_cycle;
    end
  if (failed_erases != failed_superblocks)
    error($sformatf("%0d erase fails in the NAND log, %0d armed", failed_erases,
                    failed_superblocks));
  expected_records = failed_erases < 16 ? failed_erases : 16;

  regs_read(RegIrqStatus, value, 1'b0, "IRQ_STATUS");
  if (value[3] != (failed_erases > 0))
    error($sformatf("IRQ_STATUS 0x%0h after %0d erase fails", value, failed_erases));
  regs_expect(RegsLogCount, expected_records, "ERRLOG_COUNT");
  regs_expect(RegsLogOverflow, failed_erases - expected_records, "ERRLOG_OVERFLOW");
  while (records < 20) begin
    regs_read(RegsLogCount, value, 1'b0, "ERRLOG_COUNT");
    if (value == 0) break;
    if (value != expected_records - records)
      error($sformatf("ERRLOG_COUNT %0d after %0d pops", value, records));
    regs_read(RegsLogKind, kind, 1'b0, "ERRLOG_KIND");
    if (kind[2:0] != aqf_pkg::ErrEraseFail) error($sformatf("ERRLOG_KIND 0x%0h", kind));
    regs_read(RegsLogBlock, value, 1'b0, "ERRLOG_BLOCK");
    if (value[15:0] < 1 || value[15:0] > failed_superblocks || seen.exists(int'(value[15:0])))
      error($sformatf("ERRLOG_BLOCK 0x%0h is not a new failed superblock", value));
    seen[int'(value[15:0])] = 1;

    // Records come out in the order the NAND model completed the fails
    if (fail_cycle.exists(int'(value[15:0]))) begin
      if (fail_cycle[int'(value[15:0])] < last_cycle)
        error($sformatf("record of superblock %0d, failed at cycle %0d, after one failed at %0d",
                        value[15:0], fail_cycle[int'(value[15:0])], last_cycle));
      last_cycle = fail_cycle[int'(value[15:0])];
    end

    // The record names the die and plane that were armed for its superblock
    if (int'(kind[15:8]) != int'(value[15:0]) % aqf_pkg::Dies || kind[23:16] != 8'h1)
      error($sformatf("ERRLOG_KIND 0x%08h for superblock %0d, armed on die %0d planes 0x1",
                      kind, value[15:0], int'(value[15:0]) % aqf_pkg::Dies));
    regs_expect(RegsLogLpn, 32'hFFFF_FFFF, "ERRLOG_LPN of an erase fail");
    regs_write(RegsLogPop, 32'h1, 1'b0, "ERRLOG_POP");
    records++;
  end
  if (records != expected_records)
    error($sformatf("%0d error records popped, %0d expected", records, expected_records));
  regs_expect(RegsLogKind, 0, "ERRLOG_KIND when empty");
  regs_expect(RegsLogBlock, 0, "ERRLOG_BLOCK when empty");
  regs_expect(RegsLogLpn, 0, "ERRLOG_LPN when empty");
  regs_write(RegsLogPop, 32'h1, 1'b0, "ERRLOG_POP on an empty log");
  regs_expect(RegsLogCount, 0, "ERRLOG_COUNT after a pop of an empty log");

  // The records lost to the full log are the last fails to complete
  foreach (fail_cycle[sb])
    if (!seen.exists(sb) && fail_cycle[sb] < last_cycle)
      error($sformatf("superblock %0d failed at cycle %0d but has no record, and one of %0d has",
                      sb, fail_cycle[sb], last_cycle));

  // Each failed block is marked in the retired bitmap
  foreach (fail_cycle[sb]) begin
    regs_table_access(2, sb, 0, 1'b0, 32'h0, value);
    if (value != 32'h1 << ((sb % aqf_pkg::Dies) * aqf_pkg::Planes))
      error($sformatf("retired word of superblock %0d reads 0x%0h, die %0d plane 0 failed", sb,
                      value, sb % aqf_pkg::Dies));
  end
  regs_write(RegIrqStatus, 32'hF, 1'b0, "IRQ_STATUS");
  regs_irq_pin(1'b0, "after clearing");

  // The superblocks with a failed block still carry data
  random_traffic(150, 0, 2048);
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(2048);
  ref_finish();
endtask

// Windows under traffic, then against the DRAM back door and the invariants
int regs_busy_checks = 0;

// Expected map entry of an LPN that no write or trim touches, from the
// model. A data entry is checked against the NAND unit once programmed.
function automatic void regs_check_entry(longint lpn, logic [31:0] entry, string what);
  longint unsigned seq = ref_model.seq_of(lpn);
  longint unsigned token = ref_model.token_of(lpn);
  aqf_pkg::pua_t pua;
  bit programmed;
  longint unit_token;
  logic [31:0] spare_lpn;
  logic [47:0] spare_seq;
  case (ref_model.kind_of(lpn))
    aqf_ref_pkg::aqf_ref_model::UnitUnmapped:
      if (entry != aqf_pkg::MapUnmapped)
        error($sformatf("%s: LPN 0x%0h entry 0x%08h, the model has it unmapped", what, lpn,
                        entry));
    aqf_ref_pkg::aqf_ref_model::UnitLost:
      if (entry != aqf_pkg::MapLost)
        error($sformatf("%s: LPN 0x%0h entry 0x%08h, the model has it lost", what, lpn, entry));
    default: begin
      pua = aqf_pkg::entry_to_pua(entry);
      if (!aqf_pkg::entry_is_pua(entry) || int'(pua.superblock) >= aqf_pkg::Superblocks ||
          int'(pua.page) >= aqf_pkg::SummaryPage) begin
        error($sformatf("%s: LPN 0x%0h entry 0x%08h, the model has data of sequence %0d", what,
                        lpn, entry, seq));
      end else begin
        void'(aqf_tb_pkg::flash.get_pua(pua, programmed, unit_token, spare_lpn, spare_seq));
        if (programmed && (spare_lpn != lpn[31:0] || spare_seq != seq[47:0] ||
                           longint'(unit_token) != longint'(token)))
          error($sformatf("%s: LPN 0x%0h entry 0x%08h holds LPN 0x%0h sequence %0d, expected %0d",
                          what, lpn, entry, spare_lpn, spare_seq, seq));
      end
    end
  endcase
endfunction

// A lookup of an untouched line misses, and the DRAM model answers after 60
// cycles at the earliest, so GO still reads 1 during the next transfers.
// Every write to the window is refused until GO clears, and the access ends
// with the operands it started with.
task automatic regs_window_busy_check();
  longint lpn;
  logic [31:0] value;
  logic [31:0] entry;
  int polls = 0;
  regs_busy_checks++;
  lpn = longint'(aqf_pkg::LogicalUnits) - 64 * regs_busy_checks;

  regs_write(RegMapLpn, 32'(lpn), 1'b0, "MAP_LPN");
  regs_write(RegMapData, 32'h0000_0777, 1'b0, "MAP_DATA");
  regs_write(RegMapExpected, 32'h0000_0555, 1'b0, "MAP_EXPECTED");
  regs_write(RegMapCtrl, RegsGo, 1'b0, "MAP_CTRL.GO");
  regs_write(RegMapLpn, 32'(lpn + 1), 1'b1, "MAP_LPN while busy");
  regs_write(RegMapData, 32'h1234, 1'b1, "MAP_DATA while busy");
  regs_write(RegMapExpected, 32'h1234, 1'b1, "MAP_EXPECTED while busy");
  regs_write(RegMapCtrl, RegsGo | 32'h1, 1'b1, "second GO");
  regs_write(RegMapCtrl, 32'h1, 1'b1, "MAP_CTRL without GO while busy");
  regs_read(RegMapCtrl, value, 1'b0, "MAP_CTRL while busy");
  if (!value[31] || value[1:0] != 0)
    error($sformatf("MAP_CTRL 0x%08h during a miss, expected GO and a lookup", value));
  regs_expect(RegMapLpn, 32'(lpn), "MAP_LPN kept while busy");
  regs_expect(RegMapData, 32'h0000_0777, "MAP_DATA while busy");
  regs_expect(RegMapExpected, 32'h0000_0555, "MAP_EXPECTED kept while busy");
  do begin
    regs_read(RegMapCtrl, value, 1'b0, "MAP_CTRL poll");
    polls++;
  end while (value[31] && polls < 5000);
  if (value[31]) error($sformatf("MAP_CTRL.GO stuck for LPN 0x%0h", lpn));
  if (value[1:0] != 0) error($sformatf("MAP_CTRL 0x%08h after the lookup", value));
  regs_expect(RegMapLpn, 32'(lpn), "MAP_LPN after the access");
  regs_expect(RegMapExpected, 32'h0000_0555, "MAP_EXPECTED after the access");
  regs_read(RegMapData, entry, 1'b0, "MAP_DATA");
  regs_check_entry(lpn, entry, "busy lookup");

  // The window takes writes again
  regs_write(RegMapLpn, 32'(lpn), 1'b0, "MAP_LPN after the access");
endtask

// Erase counts that a table read may return between two cycles: the
// superblock erases finished on every die 100 cycles before the first, up
// to those started on any die by the second. The slack covers the block's
// bookkeeping after the last completion.
function automatic void regs_erase_bounds(int sb, longint done_by, longint started_by,
                                          output int low, output int high);
  int done[int];
  int started[int];
  low = -1;
  high = 0;
  foreach (aqf_tb_pkg::flash.log[i]) begin
    aqf_tb_pkg::aqf_flash_op op = aqf_tb_pkg::flash.log[i];
    if (op.op != aqf_pkg::FlashErase || op.block != sb) continue;
    if (!done.exists(op.die)) begin
      done[op.die] = 0;
      started[op.die] = 0;
    end
    if (op.complete_cycle != 0 && op.complete_cycle <= done_by - 100) done[op.die]++;
    if (op.issue_cycle <= started_by) started[op.die]++;
  end
  foreach (done[die]) begin
    if (low < 0 || done[die] < low) low = done[die];
    if (started[die] > high) high = started[die];
  end
  if (low < 0) low = 0;
endfunction

task automatic test_regs_indirect();
  logic [31:0] erase_loaded[];
  logic [31:0] retired_loaded[];
  logic [31:0] value;
  logic [31:0] state_before;
  logic [31:0] entry;
  bit applied;
  bit traffic_done = 0;
  int lookups = 0;
  int stable_lookups = 0;
  int erase_reads = 0;
  int retired_superblock = 3;
  int retired_die = 1;

  ref_start("small");
  regs_wait_ready();

  // Firmware loads erase counts and a retired block before the format
  erase_loaded = new[aqf_pkg::Superblocks];
  retired_loaded = new[aqf_pkg::Superblocks];
  foreach (erase_loaded[sb]) begin
    erase_loaded[sb] = $urandom_range(0, 60);
    retired_loaded[sb] = (sb == retired_superblock) ? 32'h1 << (retired_die * aqf_pkg::Planes) :
                                                       32'h0;
    regs_table_access(1, sb, 0, 1'b1, erase_loaded[sb], value);
    if (retired_loaded[sb] != 0) regs_table_access(2, sb, 0, 1'b1, retired_loaded[sb], value);
  end
  foreach (erase_loaded[sb]) begin
    regs_table_access(1, sb, 0, 1'b0, 32'h0, value);
    if (value != erase_loaded[sb])
      error($sformatf("erase count of %0d reads %0d, loaded %0d", sb, value, erase_loaded[sb]));
    regs_table_access(2, sb, 0, 1'b0, 32'h0, value);
    if (value != retired_loaded[sb])
      error($sformatf("retired word of %0d reads 0x%0h, loaded 0x%0h", sb, value,
                      retired_loaded[sb]));
  end

  // A state write returns its data and changes nothing
  regs_table_access(3, 5, 0, 1'b0, 32'h0, state_before);
  regs_table_access(3, 5, 0, 1'b1, state_before ^ 32'h1, value);
  regs_table_access(3, 5, 0, 1'b0, 32'h0, value);
  if (value != state_before)
    error($sformatf("state of superblock 5 reads %0d after a state write, %0d before", value,
                    state_before));

  // Refused starts
  regs_write(RegTblIndex, aqf_pkg::Superblocks, 1'b0, "TBL_INDEX");
  regs_write(RegTblCtrl, RegsGo, 1'b1, "TBL_CTRL.GO past the last superblock");
  regs_expect(RegTblCtrl, 32'h3, "TBL_CTRL after a refused GO");
  regs_write(RegMapLpn, 32'(aqf_pkg::LogicalUnits), 1'b0, "MAP_LPN");
  regs_write(RegMapCtrl, RegsGo, 1'b1, "MAP_CTRL.GO past the last LPN");
  regs_expect(RegMapCtrl, 32'h0, "MAP_CTRL after a refused GO");

  ref_bring_up(1'b1);
  regs_window_busy_check();

  // Window reads while the host writes
  fork
    begin
      random_traffic(500, 0, 4096);
      send_op(aqf_pkg::HostFlush, 0, 1);
      traffic_done = 1;
    end
    begin
      while (!traffic_done) begin
        int sb = $urandom_range(0, aqf_pkg::Superblocks - 1);
        longint lpn = $urandom_range(0, 4095);
        longint change_before;
        longint started;
        bit changing;
        int low;
        int high;

        // Valid count, bounded by the victim's good data units
        regs_table_access(0, sb, 0, 1'b0, 0, value);
        if (value > aqf_ref_pkg::aqf_ref_model::victim_units(aqf_pkg::Dies * aqf_pkg::Planes))
          error($sformatf("valid count %0d of superblock %0d under traffic", value, sb));

        // Erase count between the NAND model's erases of the superblock
        started = cycle;
        regs_table_access(1, sb, 0, 1'b0, 0, value);
        regs_erase_bounds(sb, started, cycle, low, high);
        if (longint'(value) < longint'(erase_loaded[sb]) + low ||
            longint'(value) > longint'(erase_loaded[sb]) + high)
          error($sformatf("erase count of %0d reads %0d under traffic, loaded %0d plus %0d to %0d",
                          sb, value, erase_loaded[sb], low, high));
        erase_reads++;

        // The retired bitmap holds what was loaded, since no block fails
        regs_table_access(2, sb, 0, 1'b0, 0, value);
        if (value != retired_loaded[sb])
          error($sformatf("retired word of %0d reads 0x%0h under traffic, loaded 0x%0h", sb,
                          value, retired_loaded[sb]));

        // A map entry against the model, when no write or trim of the LPN
        // was in flight or accepted during the lookup
        changing = ref_model.lpn_changing(lpn);
        change_before = ref_model.last_change_of(lpn);
        regs_map_lookup(lpn, entry);
        if (!changing && !ref_model.lpn_changing(lpn) &&
            ref_model.last_change_of(lpn) == change_before) begin
          regs_check_entry(lpn, entry, "map window under traffic");
          stable_lookups++;
        end
        lookups++;
      end
    end
  join
  regs_window_busy_check();

  // Quiesce, then the map, valid counts and erase refusals from outside
  check_invariants(4096);

  // Map entries through the window against the DRAM back door
  for (int i = 0; i < 700; i++) begin
    longint lpn = (i < 512) ? longint'(i) : longint'($urandom_range(0, 4095));
    regs_map_lookup(lpn, entry);
    if (entry != dram.read_word(40'(4 * lpn)))
      error($sformatf("map window LPN 0x%0h: 0x%08h, DRAM 0x%08h", lpn, entry,
                      dram.read_word(40'(4 * lpn))));
  end

  // A compare-and-swap that misses leaves the entry
  regs_map_lookup(5, entry);
  regs_map_access(5, 2'b11, 32'h0000_1234, entry ^ 32'h1, value, applied);
  if (applied || value != entry)
    error($sformatf("failed CAS: applied %0d, old 0x%08h, entry 0x%08h", applied, value, entry));
  regs_map_lookup(5, value);
  if (value != entry) error("a failed CAS changed the entry");

  // Erase counts and retired words against the loads and the NAND model
  foreach (erase_loaded[sb]) begin
    regs_table_access(1, sb, 0, 1'b0, 32'h0, value);
    if (value != erase_loaded[sb] + aqf_tb_pkg::flash.erase_count_seen(sb))
      error($sformatf("erase count of %0d reads %0d, loaded %0d plus %0d erases seen", sb, value,
                      erase_loaded[sb], aqf_tb_pkg::flash.erase_count_seen(sb)));
    regs_table_access(2, sb, 0, 1'b0, 32'h0, value);
    if (value != retired_loaded[sb])
      error($sformatf("retired word of %0d reads 0x%0h, expected 0x%0h", sb, value,
                      retired_loaded[sb]));
  end
  if (aqf_tb_pkg::flash.erase_count(retired_die, 0, retired_superblock) != 0)
    error("the retired block was erased");
  foreach (aqf_tb_pkg::flash.log[i])
    if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashProgram &&
        aqf_tb_pkg::flash.log[i].die == retired_die &&
        aqf_tb_pkg::flash.log[i].block == retired_superblock &&
        aqf_tb_pkg::flash.log[i].planes[0])
      error("a program reached the retired block");
  $display("regs_indirect: %0d lookups under traffic, %0d against the model, %0d erase counts",
           lookups, stable_lookups, erase_reads);
  if (stable_lookups == 0 || erase_reads == 0)
    error("no map entry or erase count was checked under traffic");
  ref_finish();
endtask

// Reset with traffic in flight and an APB transfer in the first cycle after
task automatic test_regs_reset();
  regs_spec_t map[$];
  logic [31:0] value;
  int waited = 0;

  regs_spec(map);
  ref_start("small");
  ref_bring_up(1'b1);
  regs_write(RegIrqMask, 32'hF, 1'b0, "IRQ_MASK");

  for (int round = 0; round < 2; round++) begin
    random_traffic(200, 0, 4096);
    while (waited < 100000 && !(count_programs_open(cycle) > 0 &&
                                axi_read_requests > axi_read_responses)) begin
      wait_cycles(1);
      waited++;
    end
    // A map lookup of an untouched line and a divide are in flight when
    // reset falls, and both are dropped
    regs_write(RegMapLpn, 32'(aqf_pkg::LogicalUnits - 1), 1'b0, "MAP_LPN");
    regs_write(RegMapCtrl, RegsGo, 1'b0, "MAP_CTRL.GO");
    regs_write(RegsWaCtrl, 32'h1, 1'b0, "WA_CTRL.START");
    regs_read(RegMapCtrl, value, 1'b0, "MAP_CTRL before reset");
    if (!value[31]) error($sformatf("MAP_CTRL 0x%08h, the lookup was not in flight", value));
    $display("regs_reset: reset at cycle %0d with %0d commands outstanding", cycle,
             host.outstanding());
    reset_dut(8);

    // The synchronizer releases two edges after rst_ni. In round 0 the setup
    // phase of the first transfer is sampled at the first edge after that. In
    // round 1 it is sampled one edge earlier, still in reset, so the write
    // waits for the release and then takes effect.
    if (round == 0) begin
      @(posedge clk);
      regs_expect(RegId, 32'h4151_4601, "ID in the first cycle after reset");
      regs_write(RegGcStart, 9, 1'b0, "GC_START right after reset");
      regs_expect(RegGcStart, 9, "GC_START written right after reset");
    end else begin
      regs_write(RegGcStart, 9, 1'b0, "GC_START with its setup in reset");
      regs_expect(RegId, 32'h4151_4601, "ID right after reset");
      regs_expect(RegGcStart, 9, "GC_START written across the reset");
    end
    regs_write(RegStatus, 32'h0, 1'b1, "STATUS right after reset");
    regs_read(12'h0FC, value, 1'b1, "unmapped right after reset");
    regs_expect(RegStatus, 32'h0, "STATUS during the sweep");
    regs_wait_ready();

    // Everything but the write above is back at its reset value
    foreach (map[i]) begin
      logic [31:0] expected = map[i].reset;
      if (map[i].access == RegsUnmapped) continue;
      if (map[i].offset == RegGcStart) expected = 9;
      regs_expect(map[i].offset, expected, {map[i].name, " after reset"});
    end
    regs_write(RegGcStart, 8, 1'b0, "GC_START");
    regs_irq_pin(1'b0, "after reset");

    ref_model.format();
    bring_up(1'b1);
    regs_write(RegIrqMask, 32'hF, 1'b0, "IRQ_MASK");
    random_traffic(200, 0, 4096);
    send_op(aqf_pkg::HostFlush, 0, 1);
    ref_drain();
    waited = 0;
  end
  check_invariants(4096);
  ref_finish();
endtask

// Offsets and masks of the C header against this map, then APB through them
task automatic test_regs_header();
`ifdef AQF_REGS_DPI
  regs_spec_t map[$];
  string names[$];
  int shifts[$];
  logic [31:0] masks[$];
  int found[string];
  int offset;
  int mask;
  string name;
  logic [31:0] value;
  regs_spec_t by_c[$];

  regs_spec(map);
  regs_fields(names, shifts, masks);
  regs_wait_ready();

  if (aqf_header_registers() != map.size())
    error($sformatf("the header names %0d registers, the map %0d", aqf_header_registers(),
                    map.size()));
  for (int i = 0; i < aqf_header_registers(); i++) begin
    name = aqf_header_entry_of(0, i, offset, mask);
    found[name] = 1;
    foreach (map[m]) begin
      if (map[m].name != name) continue;
      if (12'(offset) != map[m].offset || offset > 12'hFFF)
        error($sformatf("%s: header offset 0x%03h, map 0x%03h", name, offset, map[m].offset));
      if (32'(mask) != map[m].mask)
        error($sformatf("%s: header mask 0x%08h, map 0x%08h", name, mask, map[m].mask));
      by_c.push_back(map[m]);
      by_c[$].offset = 12'(offset);
    end
  end
  foreach (map[m])
    if (!found.exists(map[m].name)) error({"the header lacks ", map[m].name});

  if (aqf_header_fields() != names.size())
    error($sformatf("the header names %0d fields, the map %0d", aqf_header_fields(),
                    names.size()));
  for (int i = 0; i < aqf_header_fields(); i++) begin
    bit matched = 0;
    name = aqf_header_entry_of(1, i, offset, mask);
    foreach (names[f]) begin
      if (names[f] != name) continue;
      matched = 1;
      if (offset != shifts[f] || 32'(mask) != masks[f])
        error($sformatf("%s: header shift %0d mask 0x%08h, map %0d and 0x%08h", name, offset,
                        mask, shifts[f], masks[f]));
    end
    if (!matched) error({"the map lacks header field ", name});
  end

  // Every register through the header's offsets
  foreach (by_c[i]) begin
    if (by_c[i].access == RegsUnmapped) begin
      regs_read(by_c[i].offset, value, 1'b1, {by_c[i].name, " by header"});
    end else if (by_c[i].access == RegsRo) begin
      regs_expect(by_c[i].offset, by_c[i].reset, {by_c[i].name, " by header"});
      regs_write(by_c[i].offset, 32'h0, 1'b1, {by_c[i].name, " by header"});
    end else begin
      regs_expect(by_c[i].offset, by_c[i].reset, {by_c[i].name, " by header"});
    end
  end
  regs_rw_patterns(by_c, "header");
  $display("regs_header: %0d registers and %0d fields compared", aqf_header_registers(),
           aqf_header_fields());
`else
  error("regs_header needs the build with dv/tests/aqf_regs_dpi.c and +define+AQF_REGS_DPI");
`endif
endtask
