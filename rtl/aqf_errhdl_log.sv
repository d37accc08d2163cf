// Error log of the error handler. Every error event becomes one record, and
// the records of all sources are merged round-robin into one log FIFO for the
// registers. Pulse sources have a small queue each and are counted as
// overflow when it is full, while the program-fail and map streams wait.

`include "aqf_assert.svh"

module aqf_errhdl_log
  import aqf_pkg::*;
#(
    parameter int unsigned LogDepth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Program fails, pushed only while there is room
    input  logic        fail_push_i,
    output logic        fail_room_o,
    input  err_record_t fail_record_i,

    // Summary-lost records, pushed only while there is room
    input  logic        lost_summary_push_i,
    output logic        lost_summary_room_o,
    input  err_record_t lost_summary_record_i,

    // One-cycle pulses
    input logic        erase_fail_valid_i,
    input retire_t     erase_fail_i,
    input logic        lost_valid_i,
    // The unit field is not part of a record
    /* verilator lint_off UNUSEDSIGNAL */
    input pua_t        lost_pua_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input host_lpn_t   lost_lpn_i,
    input logic        host_error_valid_i,
    input host_lpn_t   host_error_lpn_i,
    input read_place_t host_error_place_i,

    // Map DRAM error records
    input  logic        map_err_valid_i,
    output logic        map_err_ready_o,
    input  err_record_t map_err_i,

    // Log stream and overflow count
    output logic               log_valid_o,
    input  logic               log_ready_i,
    output err_record_t        log_o,
    output logic        [31:0] log_overflow_o
);

  // Queued sources, then the map stream
  localparam int unsigned QueuedSources = 5;
  localparam int unsigned Sources = QueuedSources + 1;
  localparam int unsigned MapSource = QueuedSources;
  localparam int unsigned PulseDepth = 2;

  logic        [QueuedSources-1:0] pulse_push;
  logic        [QueuedSources-1:0] pulse_room;
  err_record_t                     pulse_record [QueuedSources];
  logic        [      Sources-1:0] source_valid;
  logic        [      Sources-1:0] source_ready;
  err_record_t                     source_record[      Sources];
  logic                            log_in_valid;
  logic                            log_in_ready;
  err_record_t                     log_in;

  always_comb begin
    pulse_push = '0;
    pulse_push[0] = fail_push_i;
    pulse_push[1] = erase_fail_valid_i;
    pulse_push[2] = lost_valid_i;
    pulse_push[3] = lost_summary_push_i;
    pulse_push[4] = host_error_valid_i;
    pulse_record[0] = fail_record_i;
    pulse_record[1] = '{
        kind: ErrEraseFail,
        die: erase_fail_i.die,
        planes: erase_fail_i.planes,
        block: erase_fail_i.superblock,
        page: '0,
        lpn: UnknownLpn
    };
    pulse_record[2] = '{
        kind: ErrGcLost,
        die: lost_pua_i.die,
        planes: plane_mask_t'(1) << lost_pua_i.plane,
        block: lost_pua_i.superblock,
        page: lost_pua_i.page,
        lpn: lost_lpn_i
    };
    pulse_record[3] = lost_summary_record_i;
    pulse_record[4] = '{
        kind: ErrHostUncorrectable,
        die: host_error_place_i.die,
        planes: '0,
        block: host_error_place_i.block,
        page: host_error_place_i.page,
        lpn: host_error_lpn_i
    };
  end

  assign fail_room_o         = pulse_room[0];
  assign lost_summary_room_o = pulse_room[3];

  for (genvar source = 0; source < QueuedSources; source++) begin : g_source
    aqf_fifo #(
        .T    (err_record_t),
        .Depth(PulseDepth)
    ) u_source (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (pulse_push[source]),
        .in_ready_o (pulse_room[source]),
        .in_data_i  (pulse_record[source]),
        .out_valid_o(source_valid[source]),
        .out_ready_i(source_ready[source]),
        .out_data_o (source_record[source]),
        /* verilator lint_off PINCONNECTEMPTY */
        // Fill level not needed
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // The map engine holds its record until it is taken
  assign source_valid[MapSource]  = map_err_valid_i;
  assign source_record[MapSource] = map_err_i;
  assign map_err_ready_o          = source_ready[MapSource];

  aqf_rr_arb #(
      .T     (err_record_t),
      .Inputs(Sources)
  ) u_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (source_valid),
      .in_ready_o (source_ready),
      .in_data_i  (source_record),
      .out_valid_o(log_in_valid),
      .out_ready_i(log_in_ready),
      .out_data_o (log_in),
      /* verilator lint_off PINCONNECTEMPTY */
      // Source index not needed
      .out_index_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  aqf_fifo #(
      .T    (err_record_t),
      .Depth(LogDepth)
  ) u_log (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (log_in_valid),
      .in_ready_o (log_in_ready),
      .in_data_i  (log_in),
      .out_valid_o(log_valid_o),
      .out_ready_i(log_ready_i),
      .out_data_o (log_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Records lost at a full pulse queue
  logic [31:0] overflow_q;
  logic [ 2:0] dropped;

  assign dropped = 3'(pulse_push[1] && !pulse_room[1]) + 3'(pulse_push[2] && !pulse_room[2]) +
                   3'(pulse_push[4] && !pulse_room[4]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
    end else if ((dropped != '0) && (overflow_q != '1)) begin
      overflow_q <= overflow_q + 32'(dropped);
    end
  end

  assign log_overflow_o = overflow_q;

  `AQF_ASSERT_HANDSHAKE(errhdl_log, log_valid_o, log_ready_i, log_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(errhdl_map_err, map_err_valid_i, map_err_ready_o, map_err_i, clk_i, rst_ni)
  `AQF_ASSERT(errhdl_fail_room, fail_push_i |-> pulse_room[0], clk_i, rst_ni)
  `AQF_ASSERT(errhdl_lost_summary_room, lost_summary_push_i |-> pulse_room[3], clk_i, rst_ni)
  `AQF_ASSERT(errhdl_map_err_kind,
              map_err_valid_i |-> (map_err_i.kind inside {ErrMapRead, ErrMapWrite, ErrMapFatal}),
              clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(errhdl_log_valid_known, {log_valid_o, map_err_ready_o}, clk_i, rst_ni)

endmodule
