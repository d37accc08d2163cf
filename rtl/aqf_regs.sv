// APB4 register block. Configuration registers feed the units through
// cfg_o, counters follow the units' pulses, and two indirect windows reach
// the block manager's tables and the map. Read data and the error response
// are decoded in the setup phase and registered, so the access phase only
// drives flops. Write amplification comes from a two-cycle-per-bit restoring
// divider that runs on a snapshot of the unit counters.

`include "aqf_assert.svh"

module aqf_regs
  import aqf_pkg::*;
  import aqf_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    // Byte strobes and protection are not used by this register file
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             3:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    pready_o,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pslverr_o,
    output logic                    irq_o,

    // Control
    output cfg_t cfg_o,
    input  logic ports_open_i,
    output logic host_open_o,

    // Fatal AXI error, an event per failed request and the state until reset
    input  logic fatal_event_i,
    output logic fatal_o,
    output logic format_start_o,
    output logic format_erase_o,
    input  logic format_busy_i,
    output logic quiesce_o,
    input  logic quiesce_done_i,
    output logic quiesced_o,
    input  logic host_cmd_accept_i,
    output logic seq_load_valid_o,
    output seq_t seq_load_o,
    input  seq_t seq_next_i,

    // Status and counters
    input  superblock_count_t               free_count_i,
    input  erase_count_t                    erase_min_i,
    input  erase_count_t                    erase_max_i,
    input  logic                            erase_refused_i,
    input  logic              [       31:0] map_set_full_waits_i,
    input  logic                            gc_active_i,
    input  valid_count_t                    gc_victim_valid_i,
    input  valid_count_t                    gc_victim_units_i,
    input  logic              [       63:0] gc_credit_i,
    input  logic                            gc_lost_i,
    input  logic                            log_valid_i,
    output logic                            log_ready_o,
    input  err_record_t                     log_i,
    input  logic              [       31:0] log_overflow_i,
    input  logic                            host_unit_placed_i,
    input  logic              [Streams-1:0] stream_unit_placed_i,
    input  count_t                          nand_units_programmed_i,

    // Block manager tables
    output logic     tbl_req_valid_o,
    input  logic     tbl_req_ready_i,
    output tbl_req_t tbl_req_o,
    input  logic     tbl_rsp_valid_i,
    input  tbl_rsp_t tbl_rsp_i,

    // Map access
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    output logic     map_rsp_ready_o,
    input  map_rsp_t map_rsp_i,

    // Translation-page directory, /C only
    output logic              dir_req_valid_o,
    input  logic              dir_req_ready_i,
    output logic              dir_req_write_o,
    output logic       [31:0] dir_req_index_o,
    output map_entry_t        dir_req_wdata_o,
    input  logic              dir_rsp_valid_i,
    output logic              dir_rsp_ready_o,
    input  map_entry_t        dir_rsp_i
);

  localparam logic [31:0] IdValue = 32'h4151_4601;
  localparam int unsigned IrqBits = 5;
  localparam int unsigned IrqErrorLogged = 3;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned IrqFormatDone = 0;
  localparam int unsigned IrqQuiesceDone = 1;
  localparam int unsigned IrqEraseRefused = 2;
  localparam int unsigned IrqFatal = 4;
  localparam int unsigned StreamSlots = 4;
  localparam int unsigned SuperblockField = 16;
  // One directory entry per translation page of four map segments
  localparam int unsigned DirPageWidth = LpnWidth - $clog2(EntriesPerHandle) - 2;
  localparam logic [32:0] DirPages = 33'(1) << DirPageWidth;

  // Configuration and control state
  cfg_t               cfg_q;
  logic               enable_q;
  logic               fatal_q;
  logic               format_erase_q;
  logic               format_pending_q;
  logic               format_seen_busy_q;
  logic               quiesce_q;
  logic               quiesced_q;
  logic               quiesce_reached;
  logic [       15:0] seq_hi_q;
  logic [       31:0] erase_refused_count;
  logic [       31:0] gc_lost_count;
  logic [       63:0] host_units;
  logic [       63:0] nand_units;
  logic [       31:0] credit_hi_q;
  logic               credit_lo_read;
  logic [       31:0] stream_units        [Streams];
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_mask_q;
  logic [IrqBits-1:0] irq_set;

  // Indirect windows
  logic [        1:0] tbl_table_q;
  logic [        2:0] tbl_word_q;
  logic               tbl_write_q;
  logic               tbl_busy_q;
  logic [       31:0] tbl_index_q;
  logic [       31:0] tbl_data_q;
  logic               map_write_q;
  logic               map_cas_q;
  logic               map_busy_q;
  logic               map_applied_q;
  logic [       31:0] map_lpn_q;
  logic [       31:0] map_data_q;
  logic [       31:0] map_expected_q;
  logic               tbl_ctrl_write;
  logic               tbl_index_write;
  logic               tbl_data_write;
  logic               map_ctrl_write;
  logic               map_lpn_write;
  logic               map_data_write;
  logic               map_expected_write;
  logic               dir_write_q;
  logic               dir_busy_q;
  logic [       31:0] dir_index_q;
  logic [       31:0] dir_data_q;
  logic               dir_ctrl_write;
  logic               dir_index_write;
  logic               dir_data_write;

  // Error log
  localparam int unsigned LogCountWidth = $clog2(LogDepth + 1);
  logic                            log_head_valid;
  err_record_t                     log_head;
  logic        [LogCountWidth-1:0] log_count;
  logic                            log_pop;
  logic                            log_push_ready;
  logic        [             31:0] log_dropped_q;

  // APB decode
  logic                            decode;
  logic                            complete;
  logic                            captured_q;
  logic                            write_access;
  logic                            read_mapped;
  logic                            writable;
  logic                            refused;
  logic        [ ApbDataWidth-1:0] read_value;
  logic        [ ApbDataWidth-1:0] cfg_read;
  logic        [ ApbDataWidth-1:0] prdata_q;
  logic                            pslverr_q;
  logic        [ ApbAddrWidth-1:0] stream_offset;
  logic                            stream_hit;
  logic        [  StreamWidth-1:0] stream_index;

  // Write amplification
  logic                            wa_start;
  logic                            wa_busy;
  logic                            wa_valid;
  logic                            wa_saturated;
  logic        [             31:0] wa_quotient;

  // pready follows the captured decode, so it stays low in reset and until
  // the synchronizer releases. A transfer whose setup phase was sampled in
  // that time is decoded in its first access cycle after it and ends one
  // cycle later, as if it had just begun.
  assign decode = psel_i && (!penable_i || !captured_q);
  assign complete = psel_i && penable_i && captured_q;
  assign write_access = complete && pwrite_i && !pslverr_q;
  assign pready_o = captured_q;
  assign prdata_o = prdata_q;
  assign pslverr_o = complete && pslverr_q;

  assign stream_offset = paddr_i - AddrStreamUnits;
  assign stream_hit    = (paddr_i >= AddrStreamUnits) &&
                         (paddr_i < AddrStreamUnits + ApbAddrWidth'(4 * StreamSlots)) &&
                         (paddr_i[1:0] == 2'b00);
  assign stream_index = stream_offset[StreamWidth+1:2];

  // Only the word index within the counter block is decoded
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ApbAddrWidth-1:0] stream_offset_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign stream_offset_unused = stream_offset;

  // Read mux, evaluated in the setup phase
  always_comb begin
    read_mapped = 1'b1;
    writable    = 1'b0;
    refused     = 1'b0;
    read_value  = '0;
    unique case (paddr_i)
      AddrId:                  read_value = IdValue;
      AddrGeometry0: begin
        read_value[7:0]   = 8'(Channels);
        read_value[15:8]  = 8'(DiesPerChannel);
        read_value[23:16] = 8'(Planes);
        read_value[24]    = VariantC;
      end
      AddrGeometry1: begin
        read_value[15:0]  = 16'(PagesPerBlock);
        read_value[31:16] = 16'(Superblocks);
      end
      AddrGeometry2:           read_value[7:0] = 8'(PuaWidth);
      AddrCtrl: begin
        read_value[0] = enable_q;
        writable      = 1'b1;
      end
      AddrCmd: begin
        read_value[0] = format_pending_q;
        read_value[1] = format_erase_q;
        read_value[2] = quiesce_q;
        writable      = 1'b1;
      end
      AddrStatus: begin
        read_value[0] = ports_open_i;
        read_value[1] = format_pending_q;
        read_value[2] = quiesced_q;
        read_value[3] = host_open_o;
        read_value[4] = fatal_q;
      end
      AddrGcStart,
      AddrGcStop,
      AddrReserve,
      AddrPadTimeout,
      AddrColdLength,
      AddrSuspendHold,
      AddrSuspendHoldLast,
      AddrEraseAgeLimit,
      AddrWearThreshold,
      AddrMinGoodBlocks,
      AddrMapFootprint,
      AddrPadHandle,
      AddrMapBaseLo,
      AddrMapBaseHi,
      AddrSeqNextLo,
      AddrSeqNextHi,
      AddrAxiRetryLimit,
      AddrIrqMask: begin
        read_value = cfg_read;
        writable   = 1'b1;
      end
      AddrFreeCount:           read_value = 32'(free_count_i);
      AddrEraseSpread:         read_value = {erase_max_i, erase_min_i};
      AddrEraseRefused:        read_value = erase_refused_count;
      AddrMapSetFullWaits:     read_value = map_set_full_waits_i;
      AddrGcStatus:            read_value[0] = gc_active_i;
      AddrGcVictimValid:       read_value = 32'(gc_victim_valid_i);
      AddrGcVictimUnits:       read_value = 32'(gc_victim_units_i);
      AddrGcCredit:            read_value = gc_credit_i[31:0];
      AddrGcCreditHi:          read_value = credit_hi_q;
      AddrGcLostUnits:         read_value = gc_lost_count;
      AddrWaCtrl: begin
        read_value[0] = wa_busy;
        read_value[1] = wa_valid;
        read_value[2] = wa_saturated;
        writable      = 1'b1;
      end
      AddrWriteAmp: begin
        if (wa_valid) begin
          read_value = wa_saturated ? '1 : wa_quotient;
        end
      end
      AddrHostUnitsLo:         read_value = host_units[31:0];
      AddrHostUnitsHi:         read_value = host_units[63:32];
      AddrNandUnitsLo:         read_value = nand_units[31:0];
      AddrNandUnitsHi:         read_value = nand_units[63:32];
      AddrTblCtrl: begin
        read_value[1:0] = tbl_table_q;
        read_value[4:2] = tbl_word_q;
        read_value[8]   = tbl_write_q;
        read_value[31]  = tbl_busy_q;
        writable        = !tbl_busy_q;
        refused         = pwdata_i[31] && (tbl_index_q >= 32'(Superblocks));
      end
      AddrTblIndex: begin
        read_value = tbl_index_q;
        writable   = !tbl_busy_q;
      end
      AddrTblData: begin
        read_value = tbl_data_q;
        writable   = !tbl_busy_q;
      end
      AddrMapCtrl: begin
        read_value[0]  = map_write_q;
        read_value[1]  = map_cas_q;
        read_value[30] = map_applied_q;
        read_value[31] = map_busy_q;
        writable       = !map_busy_q;
        refused        = pwdata_i[31] && (64'(map_lpn_q) >= 64'(LogicalUnits));
      end
      AddrMapLpn: begin
        read_value = map_lpn_q;
        writable   = !map_busy_q;
      end
      AddrMapData: begin
        read_value = map_data_q;
        writable   = !map_busy_q;
      end
      AddrMapExpected: begin
        read_value = map_expected_q;
        writable   = !map_busy_q;
      end
      AddrDirCtrl: begin
        read_mapped    = VariantC;
        read_value[0]  = dir_write_q;
        read_value[31] = dir_busy_q;
        writable       = !dir_busy_q;
        refused        = pwdata_i[31] && (33'(dir_index_q) >= DirPages);
      end
      AddrDirIndex: begin
        read_mapped = VariantC;
        read_value  = dir_index_q;
        writable    = !dir_busy_q;
      end
      AddrDirData: begin
        read_mapped = VariantC;
        read_value  = dir_data_q;
        writable    = !dir_busy_q;
      end
      AddrLogCount:            read_value = 32'(log_count);
      AddrLogOverflow:         read_value = log_overflow_i + log_dropped_q;
      AddrLogKind: begin
        if (log_head_valid) begin
          read_value[3:0]   = log_head.kind;
          read_value[15:8]  = 8'(log_head.die);
          read_value[23:16] = 8'(log_head.planes);
        end
      end
      AddrLogBlock: begin
        if (log_head_valid) begin
          read_value[15:0]  = 16'(log_head.block);
          read_value[31:16] = 16'(log_head.page);
        end
      end
      AddrLogLpn:              read_value = log_head_valid ? log_head.lpn : '0;
      AddrLogPop, AddrIrqTest: writable = 1'b1;
      AddrIrqStatus: begin
        read_value = 32'(irq_status_q);
        writable   = 1'b1;
      end
      default: begin
        if (stream_hit) begin
          if (32'(stream_index) < Streams) begin
            read_value = stream_units[stream_index];
          end
        end else begin
          read_mapped = 1'b0;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q <= 1'b0;
      prdata_q   <= '0;
      pslverr_q  <= 1'b0;
    end else if (decode) begin
      captured_q <= 1'b1;
      prdata_q   <= pwrite_i ? '0 : read_value;
      pslverr_q  <= !read_mapped || (pwrite_i && (!writable || refused));
    end else if (complete) begin
      captured_q <= 1'b0;
      prdata_q   <= '0;
    end
  end

  // The balance can cross zero between two transfers, so a read of the low
  // half takes the high half in the same cycle and the high half reads that
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_hi_q <= '0;
    end else if (credit_lo_read) begin
      credit_hi_q <= gc_credit_i[63:32];
    end
  end

  assign credit_lo_read = decode && !pwrite_i && (paddr_i == AddrGcCredit);

  // Configuration read-back
  always_comb begin
    cfg_read = '0;
    unique case (paddr_i)
      AddrGcStart: cfg_read = 32'(cfg_q.gc_start);
      AddrGcStop: cfg_read = 32'(cfg_q.gc_stop);
      AddrReserve: cfg_read = 32'(cfg_q.reserve);
      AddrPadTimeout: cfg_read = cfg_q.pad_timeout;
      AddrColdLength: cfg_read = 32'(cfg_q.cold_length);
      AddrSuspendHold: cfg_read = 32'(cfg_q.suspend_hold);
      AddrSuspendHoldLast: cfg_read = 32'(cfg_q.suspend_hold_last);
      AddrEraseAgeLimit: cfg_read = cfg_q.erase_age_limit;
      AddrWearThreshold: cfg_read = 32'(cfg_q.wear_threshold);
      AddrMinGoodBlocks: cfg_read = 32'(cfg_q.min_good_blocks);
      AddrMapFootprint: cfg_read = 32'(cfg_q.map_footprint_limit);
      AddrPadHandle: cfg_read = 32'(cfg_q.pad_handle);
      AddrMapBaseLo: cfg_read = cfg_q.map_base[31:0];
      AddrMapBaseHi: cfg_read = 32'(cfg_q.map_base[AxiAddrWidth-1:32]);
      AddrSeqNextLo: cfg_read = seq_next_i[31:0];
      AddrSeqNextHi: cfg_read = 32'(seq_next_i[SeqWidth-1:32]);
      AddrIrqMask: cfg_read = 32'(irq_mask_q);
      AddrAxiRetryLimit: cfg_read = 32'(cfg_q.axi_retry_limit);
      default: ;
    endcase
  end

  // Watermarks above the superblock count would wrap in the units, so a
  // write clamps them to the count
  function automatic superblock_count_t clamp_superblocks(logic [SuperblockField-1:0] value);
    if (value > SuperblockField'(Superblocks)) begin
      return superblock_count_t'(Superblocks);
    end
    return superblock_count_t'(value);
  endfunction

  // Configuration registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q.map_base            <= '0;
      cfg_q.gc_start            <= superblock_count_t'(DefaultGcStart);
      cfg_q.gc_stop             <= superblock_count_t'(DefaultGcStop);
      cfg_q.reserve             <= superblock_count_t'(DefaultReserve);
      cfg_q.pad_timeout         <= 32'(DefaultPadTimeout);
      cfg_q.cold_length         <= length_t'(DefaultColdLength);
      cfg_q.suspend_hold        <= 16'(DefaultSuspendHold);
      cfg_q.suspend_hold_last   <= 16'(DefaultSuspendHoldLast);
      cfg_q.erase_age_limit     <= 32'(DefaultEraseAgeLimit);
      cfg_q.wear_threshold      <= erase_count_t'(DefaultWearThreshold);
      cfg_q.min_good_blocks     <= 16'(DefaultMinGoodBlocks);
      cfg_q.map_footprint_limit <= '0;
      cfg_q.pad_handle          <= '0;
      cfg_q.axi_retry_limit     <= 8'(DefaultAxiRetryLimit);
      enable_q                  <= 1'b0;
      seq_hi_q                  <= '0;
      irq_mask_q                <= '0;
    end else if (write_access) begin
      unique case (paddr_i)
        AddrCtrl: enable_q <= pwdata_i[0];
        AddrGcStart: cfg_q.gc_start <= clamp_superblocks(pwdata_i[SuperblockField-1:0]);
        AddrGcStop: cfg_q.gc_stop <= clamp_superblocks(pwdata_i[SuperblockField-1:0]);
        AddrReserve: cfg_q.reserve <= clamp_superblocks(pwdata_i[SuperblockField-1:0]);
        AddrPadTimeout: cfg_q.pad_timeout <= pwdata_i;
        AddrColdLength: cfg_q.cold_length <= length_t'(pwdata_i);
        AddrSuspendHold: cfg_q.suspend_hold <= pwdata_i[15:0];
        AddrSuspendHoldLast: cfg_q.suspend_hold_last <= pwdata_i[15:0];
        AddrEraseAgeLimit: cfg_q.erase_age_limit <= pwdata_i;
        AddrWearThreshold: cfg_q.wear_threshold <= erase_count_t'(pwdata_i);
        AddrMinGoodBlocks: cfg_q.min_good_blocks <= pwdata_i[15:0];
        AddrMapFootprint:
        cfg_q.map_footprint_limit <= clamp_superblocks(pwdata_i[SuperblockField-1:0]);
        AddrPadHandle: cfg_q.pad_handle <= handle_t'(pwdata_i);
        AddrAxiRetryLimit: cfg_q.axi_retry_limit <= pwdata_i[7:0];
        AddrMapBaseLo: cfg_q.map_base[31:0] <= {pwdata_i[31:5], 5'b0};
        AddrMapBaseHi: cfg_q.map_base[AxiAddrWidth-1:32] <= pwdata_i[AxiAddrWidth-33:0];
        AddrSeqNextHi: seq_hi_q <= pwdata_i[15:0];
        AddrIrqMask: irq_mask_q <= pwdata_i[IrqBits-1:0];
        AddrLogPop: ;
        default: ;
      endcase
    end
  end

  assign cfg_o = cfg_q;
  // The host port closes for good at a fatal AXI error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
    end else if (fatal_event_i) begin
      fatal_q <= 1'b1;
    end
  end

  assign fatal_o = fatal_q;
  assign host_open_o = enable_q && ports_open_i && !fatal_q;

  // Sequence number load
  assign seq_load_valid_o = write_access && (paddr_i == AddrSeqNextLo);
  assign seq_load_o = {seq_hi_q, pwdata_i};

  // Format and quiesce commands
  assign format_start_o = write_access && (paddr_i == AddrCmd) && pwdata_i[0] && !format_pending_q;
  assign format_erase_o = format_start_o ? pwdata_i[1] : format_erase_q;
  assign quiesce_o = quiesce_q;
  assign quiesced_o = quiesced_q;

  // A quiesce is not reached in the cycle a host command is accepted, because
  // that command is not yet counted in flight. The request then stays up.
  assign quiesce_reached = quiesce_q && quiesce_done_i && !host_cmd_accept_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      format_pending_q   <= 1'b0;
      format_seen_busy_q <= 1'b0;
      format_erase_q     <= 1'b0;
      quiesce_q          <= 1'b0;
      quiesced_q         <= 1'b0;
    end else begin
      if (format_start_o) begin
        format_pending_q   <= 1'b1;
        format_seen_busy_q <= 1'b0;
        format_erase_q     <= pwdata_i[1];
      end else if (format_pending_q) begin
        if (format_busy_i) begin
          format_seen_busy_q <= 1'b1;
        end else if (format_seen_busy_q) begin
          format_pending_q <= 1'b0;
        end
      end

      if (write_access && (paddr_i == AddrCmd) && pwdata_i[2]) begin
        quiesce_q <= 1'b1;
      end else if (quiesce_reached) begin
        quiesce_q <= 1'b0;
      end

      // Quiesced until the next host command or format
      if (host_cmd_accept_i || format_start_o) begin
        quiesced_q <= 1'b0;
      end else if (quiesce_reached) begin
        quiesced_q <= 1'b1;
      end
    end
  end

  // Counters and write amplification
  assign wa_start = write_access && (paddr_i == AddrWaCtrl) && pwdata_i[0];

  aqf_regs_count u_count (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .host_unit_placed_i     (host_unit_placed_i),
      .stream_unit_placed_i   (stream_unit_placed_i),
      .nand_units_programmed_i(nand_units_programmed_i),
      .erase_refused_i        (erase_refused_i),
      .gc_lost_i              (gc_lost_i),
      .host_units_o           (host_units),
      .nand_units_o           (nand_units),
      .erase_refused_o        (erase_refused_count),
      .gc_lost_o              (gc_lost_count),
      .stream_units_o         (stream_units),
      .wa_start_i             (wa_start),
      .wa_busy_o              (wa_busy),
      .wa_valid_o             (wa_valid),
      .wa_saturated_o         (wa_saturated),
      .wa_quotient_o          (wa_quotient)
  );

  // Error log, read at its head and popped by a write

  // The log never holds back the error handler: a record that finds the
  // FIFO full is counted as an overflow
  assign log_ready_o = 1'b1;
  assign log_pop     = write_access && (paddr_i == AddrLogPop) && pwdata_i[0] && log_head_valid;

  aqf_fifo #(
      .T    (err_record_t),
      .Depth(LogDepth)
  ) u_log_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (log_valid_i),
      .in_ready_o (log_push_ready),
      .in_data_i  (log_i),
      .out_valid_o(log_head_valid),
      .out_ready_i(log_pop),
      .out_data_o (log_head),
      .count_o    (log_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_dropped_q <= '0;
    end else if (log_valid_i && !log_push_ready) begin
      log_dropped_q <= log_dropped_q + 32'd1;
    end
  end

  // Interrupts
  always_comb begin
    irq_set = '0;
    irq_set[IrqErrorLogged] = log_valid_i;
    irq_set[IrqFormatDone] = format_pending_q && format_seen_busy_q && !format_busy_i;
    irq_set[IrqQuiesceDone] = quiesce_reached;
    irq_set[IrqEraseRefused] = erase_refused_i;
    irq_set[IrqFatal] = fatal_event_i;
    if (write_access && (paddr_i == AddrIrqTest)) begin
      irq_set = irq_set | pwdata_i[IrqBits-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      if (write_access && (paddr_i == AddrIrqStatus)) begin
        irq_status_q <= (irq_status_q & ~pwdata_i[IrqBits-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
    end
  end

  assign irq_o           = |(irq_status_q & irq_mask_q);

  // Block manager table window
  assign tbl_ctrl_write  = write_access && (paddr_i == AddrTblCtrl);
  assign tbl_index_write = write_access && (paddr_i == AddrTblIndex);
  assign tbl_data_write  = write_access && (paddr_i == AddrTblData);

  aqf_regs_tbl_window u_tbl_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_write_i   (tbl_ctrl_write),
      .index_write_i  (tbl_index_write),
      .data_write_i   (tbl_data_write),
      .wdata_i        (pwdata_i),
      .table_o        (tbl_table_q),
      .word_o         (tbl_word_q),
      .write_o        (tbl_write_q),
      .busy_o         (tbl_busy_q),
      .index_o        (tbl_index_q),
      .data_o         (tbl_data_q),
      .tbl_req_valid_o(tbl_req_valid_o),
      .tbl_req_ready_i(tbl_req_ready_i),
      .tbl_req_o      (tbl_req_o),
      .tbl_rsp_valid_i(tbl_rsp_valid_i),
      .tbl_rsp_i      (tbl_rsp_i)
  );

  // Map window
  assign map_ctrl_write     = write_access && (paddr_i == AddrMapCtrl);
  assign map_lpn_write      = write_access && (paddr_i == AddrMapLpn);
  assign map_data_write     = write_access && (paddr_i == AddrMapData);
  assign map_expected_write = write_access && (paddr_i == AddrMapExpected);

  aqf_regs_map_window u_map_window (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctrl_write_i    (map_ctrl_write),
      .lpn_write_i     (map_lpn_write),
      .data_write_i    (map_data_write),
      .expected_write_i(map_expected_write),
      .wdata_i         (pwdata_i),
      .write_o         (map_write_q),
      .cas_o           (map_cas_q),
      .busy_o          (map_busy_q),
      .applied_o       (map_applied_q),
      .lpn_o           (map_lpn_q),
      .data_o          (map_data_q),
      .expected_o      (map_expected_q),
      .map_req_valid_o (map_req_valid_o),
      .map_req_ready_i (map_req_ready_i),
      .map_req_o       (map_req_o),
      .map_rsp_valid_i (map_rsp_valid_i),
      .map_rsp_ready_o (map_rsp_ready_o),
      .map_rsp_i       (map_rsp_i)
  );

  // Directory window, /C only. In /D its offsets decode as unmapped, so no
  // write reaches it and the window stays idle.
  assign dir_ctrl_write  = write_access && (paddr_i == AddrDirCtrl);
  assign dir_index_write = write_access && (paddr_i == AddrDirIndex);
  assign dir_data_write  = write_access && (paddr_i == AddrDirData);

  aqf_regs_dir_window u_dir_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_write_i   (dir_ctrl_write),
      .index_write_i  (dir_index_write),
      .data_write_i   (dir_data_write),
      .wdata_i        (pwdata_i),
      .write_o        (dir_write_q),
      .busy_o         (dir_busy_q),
      .index_o        (dir_index_q),
      .data_o         (dir_data_q),
      .dir_req_valid_o(dir_req_valid_o),
      .dir_req_ready_i(dir_req_ready_i),
      .dir_req_write_o(dir_req_write_o),
      .dir_req_index_o(dir_req_index_o),
      .dir_req_wdata_o(dir_req_wdata_o),
      .dir_rsp_valid_i(dir_rsp_valid_i),
      .dir_rsp_ready_o(dir_rsp_ready_o),
      .dir_rsp_i      (dir_rsp_i)
  );

  `AQF_ASSERT_KNOWN(regs_irq_known, irq_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(regs_pslverr_known, pslverr_o, clk_i, rst_ni)
  `AQF_ASSERT(regs_ready_in_access, pready_o |-> (psel_i && penable_i), clk_i, rst_ni)

endmodule
