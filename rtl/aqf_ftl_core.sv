// Aqueduct-FTL core. Host commands pass the intake and hazard table, read
// units look up the map and go to the die scheduler through the read router,
// and write units are placed by the allocator, which updates the map and
// builds one-shot programs. The block manager follows every map change to
// keep valid counts and hands out free superblocks. The map engine is the
// variant's own, picked by aqf_pkg::VariantC.

`include "aqf_assert.svh"

module aqf_ftl_core
  import aqf_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,

    // Host command and completion
    input  logic                    host_cmd_valid_i,
    output logic                    host_cmd_ready_o,
    input  host_cmd_t               host_cmd_i,
    output logic                    host_cpl_valid_o,
    input  logic                    host_cpl_ready_i,
    output host_cpl_t               host_cpl_o,

    // Buffer write handles, owned handles, command and response
    input  logic                    buf_whandle_valid_i,
    output logic                    buf_whandle_ready_o,
    input  handle_t                 buf_whandle_i,
    input  logic                    buf_alloc_valid_i,
    output logic                    buf_alloc_ready_o,
    input  handle_t                 buf_alloc_handle_i,
    output logic                    buf_cmd_valid_o,
    input  logic                    buf_cmd_ready_i,
    output buf_cmd_t                buf_cmd_o,
    input  logic                    buf_rsp_valid_i,
    output logic                    buf_rsp_ready_o,
    input  buf_rsp_t                buf_rsp_i,

    // Flash channels
    output logic [Channels-1:0]     fcmd_valid_o,
    input  logic [Channels-1:0]     fcmd_ready_i,
    output flash_beat_t             fcmd_o        [Channels],
    input  logic [Channels-1:0]     fcpl_valid_i,
    output logic [Channels-1:0]     fcpl_ready_o,
    input  flash_cpl_t              fcpl_i        [Channels],
    input  logic [Channels-1:0]     fch_idle_i,
    output logic                    flash_halt_o,

    // AXI4 master, map engine /D
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [AxiIdWidth-1:0]   m_axi_awid_o,
    output logic [AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic [7:0]              m_axi_awlen_o,
    output logic [2:0]              m_axi_awsize_o,
    output logic [1:0]              m_axi_awburst_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [AxiDataWidth-1:0] m_axi_wdata_o,
    output logic [AxiDataWidth/8-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic [AxiIdWidth-1:0]   m_axi_bid_i,
    input  logic [1:0]              m_axi_bresp_i,
    output logic                    m_axi_arvalid_o,
    input  logic                    m_axi_arready_i,
    output logic [AxiIdWidth-1:0]   m_axi_arid_o,
    output logic [AxiAddrWidth-1:0] m_axi_araddr_o,
    output logic [7:0]              m_axi_arlen_o,
    output logic [2:0]              m_axi_arsize_o,
    output logic [1:0]              m_axi_arburst_o,
    input  logic                    m_axi_rvalid_i,
    output logic                    m_axi_rready_o,
    input  logic [AxiIdWidth-1:0]   m_axi_rid_i,
    input  logic [AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic [1:0]              m_axi_rresp_i,
    input  logic                    m_axi_rlast_i,

    // APB4 registers and interrupt
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [ApbAddrWidth-1:0] paddr_i,
    input  logic [ApbDataWidth-1:0] pwdata_i,
    input  logic [3:0]              pstrb_i,
    input  logic [2:0]              pprot_i,
    output logic                    pready_o,
    output logic [ApbDataWidth-1:0] prdata_o,
    output logic                    pslverr_o,
    output logic                    irq_o
);

  // Die scheduler enqueue ports, completions return to the same port
  localparam int unsigned DiePortHostRead = 0;
  localparam int unsigned DiePortGcRead = 1;
  localparam int unsigned DiePortProgram = 2;
  localparam int unsigned DiePortErase = 3;
  localparam int unsigned DiePortMap = 4;
  localparam int unsigned DiePorts = 5;

  // Buffer command producers
  localparam int unsigned BufPortAlloc = 0;
  localparam int unsigned BufPortRead = 1;
  localparam int unsigned BufPortGc = 2;
  localparam int unsigned BufPortMap = 3;
  localparam int unsigned BufPortDrop = 4;
  localparam int unsigned BufPorts = 5;

  // Owned-handle consumers
  localparam int unsigned HandlePortAlloc = 0;
  localparam int unsigned HandlePortGc = 1;
  localparam int unsigned HandlePortMap = 2;
  localparam int unsigned HandlePorts = 3;

  logic rst_n;

  // Reset release
  aqf_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // The flash completion and buffer response ports open one cycle after the
  // release. Their consumers would otherwise show ready from reset values
  // (an empty FIFO, the drain that discards completions) while in reset.
  logic                ports_open_q;
  logic [Channels-1:0] fcpl_valid;
  logic [Channels-1:0] fcpl_ready;
  logic                buf_rsp_valid;
  logic                buf_rsp_ready;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ports_open_q <= 1'b0;
    end else begin
      ports_open_q <= 1'b1;
    end
  end

  assign fcpl_valid      = fcpl_valid_i & {Channels{ports_open_q}};
  assign fcpl_ready_o    = fcpl_ready & {Channels{ports_open_q}};
  assign buf_rsp_valid   = buf_rsp_valid_i && ports_open_q;
  assign buf_rsp_ready_o = buf_rsp_ready && ports_open_q;

  // Configuration and control
  cfg_t              cfg;
  logic              host_open;
  logic              format_start;
  logic              format_erase;
  logic              format_busy;
  logic              blkmgr_format_busy;
  logic              map_format_busy;
  logic              quiesce_req;
  logic              quiesce_done;
  logic              quiesced;
  logic              errhdl_idle;
  logic              gc_hold;
  logic              map_fatal;
  logic              fatal;
  logic              gc_quiet;
  logic              map_quiesce_done;
  logic              alloc_idle;
  logic              intake_idle;
  logic              map_init_done;
  logic              alloc_init_done;
  logic              blkmgr_init_done;
  logic              blkmgr_formatted;
  logic              closed_any;
  logic              diesched_init_done;
  logic              drained;
  logic              ports_open;
  superblock_count_t free_count;
  logic              seq_load_valid;
  seq_t              seq_load;
  seq_t              seq_next;
  erase_count_t      erase_min;
  erase_count_t      erase_max;
  logic              erase_refused;
  logic              erase_fail_valid;
  retire_t           erase_fail;
  logic [31:0]       map_set_full_waits;

  // Directory window, read only by the /C map engine
  /* verilator lint_off UNUSEDSIGNAL */
  logic              dir_req_valid;
  logic              dir_req_write;
  logic [31:0]       dir_req_index;
  map_entry_t        dir_req_wdata;
  logic              dir_rsp_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              dir_req_ready;
  logic              dir_rsp_valid;
  map_entry_t        dir_rsp;
  logic              host_unit_placed;
  logic              gc_unit_placed;
  logic [Streams-1:0] stream_unit_placed;
  count_t            nand_units_programmed;

  // Table access from the registers
  logic              tbl_req_valid;
  logic              tbl_req_ready;
  tbl_req_t tbl_req;
  logic              tbl_rsp_valid;
  tbl_rsp_t tbl_rsp;

  // Map engine ports
  logic [MapPorts-1:0] map_req_valid;
  logic [MapPorts-1:0] map_req_ready;
  map_req_t            map_req       [MapPorts];
  logic [MapPorts-1:0] map_rsp_valid;
  logic [MapPorts-1:0] map_rsp_ready;
  map_rsp_t            map_rsp       [MapPorts];
  logic                map_change_valid;
  logic                map_change_ready;
  // Map-block GC (/C): directory reads and load-dirty
  logic                  gc_dir_req_valid;
  logic                  gc_dir_req_ready;
  aqf_gc_pkg::map_page_t gc_dir_req_page;
  logic                  gc_dir_rsp_valid;
  map_entry_t            gc_dir_rsp;
  logic                  load_dirty_valid;
  logic                  map_fence_drained;
  logic                  map_flush;
  logic                  map_quiesce;
  logic                  gc_fence_drained;
  logic                  load_dirty_ready;
  aqf_gc_pkg::map_page_t load_dirty_page;
  logic                  map_unit_placed;
  map_change_t         map_change;
  logic [         1:0] change_head_valid;
  logic [         1:0] change_head_taken;
  // Records are read once the error handler takes them
  /* verilator lint_off UNUSEDSIGNAL */
  logic                map_err_valid;
  err_record_t         map_err;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                map_err_ready;

  // Intake to allocator and flush fence
  logic               host_unit_valid;
  logic               host_unit_ready;
  host_unit_t         host_unit;
  logic               alloc_unit_valid;
  logic               alloc_unit_ready;
  logic [Streams-1:0] host_drop;
  logic               write_rsp_valid;
  logic               write_rsp_ready;
  map_rsp_t           write_rsp;
  logic       fence_valid;
  logic       fence_ready;
  tag_t       fence_tag;
  logic       fence_done_valid;
  logic       fence_done_ready;
  tag_t       fence_done_tag;
  logic       fence_done_lost;

  // Read router
  logic            read_lookup_valid;
  logic            read_lookup_ready;
  map_req_t        read_lookup;
  logic            pend_lookup_valid;
  logic            pend_lookup_ready;
  pending_lookup_t pend_lookup;
  logic            pend_result_valid;
  logic            pend_result_ready;
  pending_result_t pend_result;
  logic            unit_done_valid;
  logic            unit_done_ready;
  unit_done_t      unit_done;
  read_place_t     host_cpl_place;
  logic            buf_done_valid;
  logic            buf_done_ready;
  logic            read_fence_flip;
  logic            read_fence_drained;
  logic            lookup_drain_flip;
  logic            lookup_drain_done;

  // Die scheduler ports
  logic [DiePorts-1:0] die_req_valid;
  logic [DiePorts-1:0] die_req_ready;
  die_req_t            die_req       [DiePorts];
  logic [DiePorts-1:0] die_cpl_valid;
  logic [DiePorts-1:0] die_cpl_ready;
  die_cpl_t            die_cpl       [DiePorts];
  logic                gc_data_release;
  logic [Channels-1:0] pend_rd_en;
  pending_addr_t       pend_rd_addr  [Channels];
  pending_unit_t       pend_rd_data  [Channels];

  // Block manager
  logic        sb_req_valid;
  logic        sb_req_ready;
  stream_t     sb_req_stream;
  logic        sb_grant_valid;
  logic        sb_grant_ready;
  sb_grant_t   sb_grant;
  logic        sb_closed_valid;
  logic        sb_closed_ready;
  superblock_t sb_closed;
  logic        victim_req_valid;
  logic        victim_req_ready;
  logic        victim_valid;
  logic        victim_ready;
  victim_t     victim;
  logic        gc_erase_valid;
  logic        gc_erase_ready;
  superblock_t gc_erase;
  logic        erase_valid;
  logic        erase_ready;
  superblock_t erase;
  logic        gc_erase_done_valid;
  logic        gc_erase_done_ready;
  erase_done_t gc_erase_done;
  logic        retire_valid;
  logic        retire_ready;
  retire_t retire;

  // Error handler
  logic          err_fail_valid;
  logic          err_fail_ready;
  stream_t       err_fail_stream;
  die_t          err_fail_die;
  pending_slot_t err_fail_slot;
  superblock_t   err_fail_superblock;
  page_t         err_fail_page;
  logic          err_fail_summary;
  plane_mask_t   err_fail_planes;
  logic          err_fail_defer;
  logic          err_clear_valid;
  logic          err_clear_ready;
  stream_t       err_clear_stream;
  superblock_t   err_clear_superblock;
  die_t          err_clear_die;
  plane_mask_t   err_clear_planes;
  logic          err_clear_table_ok;
  handle_t       err_clear_handles     [Planes][SummaryHandles];
  page_t         err_clear_extent;
  logic          err_reissue_valid;
  logic          err_reissue_ready;
  stream_t       err_reissue_stream;
  die_t          err_reissue_die;
  pending_slot_t err_reissue_slot;
  logic          err_reissue_done_valid;
  logic          err_reissue_done_ready;
  handle_t       err_reissue_handles   [Planes][SummaryHandles];
  stream_t       err_query_stream;
  die_t          err_query_die;
  superblock_t   err_query_superblock;
  plane_mask_t   err_query_planes;
  logic          err_query_busy;
  logic          err_take_valid;
  stream_t       err_take_stream;
  die_t          err_take_die;
  superblock_t   err_take_superblock;
  plane_mask_t   err_take_planes;
  logic          err_take_done_ready;
  logic          err_take_ready;
  logic          err_take_done_valid;
  logic          err_take_summary;
  handle_t       err_take_handles      [Planes][SummaryHandles];
  logic          err_map_valid;
  logic          err_map_ready;
  map_req_t      err_map;
  logic          scrub_valid;
  logic          scrub_ready;
  superblock_t   scrub_superblock;
  die_t          scrub_die;
  plane_mask_t   scrub_planes;
  handle_t       scrub_handles         [Planes][SummaryHandles];
  page_t         scrub_pages           [Planes];
  logic          scrub_done;
  logic          alloc_closed_valid;
  logic          alloc_closed_ready;
  superblock_t   alloc_closed;
  logic          err_log_valid;
  logic          err_log_ready;
  err_record_t   err_log;
  logic [31:0]   err_log_overflow;

  // GC engine status and buffer responses
  logic        gc_active;
  logic        gc_buf_rsp_valid;
  logic        gc_buf_rsp_ready;
  // Read only by the /C map engine
  /* verilator lint_off UNUSEDSIGNAL */
  logic        map_buf_rsp_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        map_buf_rsp_ready;
  logic        gc_lost_valid;
  pua_t        gc_lost_pua;
  host_lpn_t   gc_lost_lpn;
  valid_count_t gc_victim_valid;
  valid_count_t gc_victim_units;
  logic signed [2*ValidCountWidth+1:0] gc_credit_balance;

  // GC units and pacing
  logic [31:0] gc_durable;
  logic [31:0] gc_placed_total;
  logic     gc_unit_valid;
  logic     gc_unit_ready;
  logic     gc_drop;
  gc_unit_t gc_unit;
  logic     host_pace_ok;
  logic     host_unit_taken;

  // Map stream between the /C map engine and the allocator
  logic          map_unit_valid;
  pending_unit_t map_unit;
  // Read only by the /C map engine
  /* verilator lint_off UNUSEDSIGNAL */
  logic          map_unit_ready;
  logic          map_placed_valid;
  pua_t          map_placed;
  logic          map_passed_valid;
  pua_t          map_passed;
  logic          map_failed_valid;
  pua_t          map_failed;
  logic          map_data_release;
  /* verilator lint_on UNUSEDSIGNAL */

  // Buffer command producers and handle consumers
  logic [BufPorts-1:0]    buf_cmd_valid;
  logic [BufPorts-1:0]    buf_cmd_ready;
  buf_cmd_t               buf_cmd        [BufPorts];
  logic [HandlePorts-1:0] own_valid;
  logic [HandlePorts-1:0] own_ready;

  // A format lasts until the map engine has dropped its cache as well. In /C
  // its directory sweep runs on long after the block manager has finished.
  assign format_busy = blkmgr_format_busy || map_format_busy;

  // Ports open once every table sweep and the channel drain are done
  assign ports_open = map_init_done && alloc_init_done && blkmgr_init_done &&
                      diesched_init_done && drained;
  // GC takes no new victim during a quiesce or while quiesced, so a quiesced
  // map and its valid counts stay consistent until the next host command.
  // The hold follows the quiesced state rather than the idle condition
  // below, which a MAP_* access clears while it runs. Scrubs are held only
  // once quiesced, because reaching the quiesce waits for them.
  assign gc_hold      = quiesce_req || quiesced;
  assign quiesce_done = map_quiesce_done && alloc_idle && intake_idle && gc_quiet && errhdl_idle;

  // Registers
  aqf_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (pprot_i),
      .pready_o          (pready_o),
      .prdata_o          (prdata_o),
      .pslverr_o         (pslverr_o),
      .irq_o             (irq_o),
      .cfg_o             (cfg),
      .ports_open_i      (ports_open),
      .host_open_o       (host_open),
      .fatal_event_i     (map_fatal),
      .fatal_o           (fatal),
      .format_start_o    (format_start),
      .format_erase_o    (format_erase),
      .format_busy_i     (format_busy),
      .quiesce_o         (quiesce_req),
      .quiesce_done_i    (quiesce_done),
      .quiesced_o        (quiesced),
      .host_cmd_accept_i (host_cmd_valid_i && host_cmd_ready_o),
      .seq_load_valid_o  (seq_load_valid),
      .seq_load_o        (seq_load),
      .seq_next_i        (seq_next),
      .free_count_i      (free_count),
      .erase_min_i       (erase_min),
      .erase_max_i       (erase_max),
      .erase_refused_i   (erase_refused),
      .map_set_full_waits_i(map_set_full_waits),
      .gc_active_i       (gc_active),
      .gc_victim_valid_i (gc_victim_valid),
      .gc_victim_units_i (gc_victim_units),
      .gc_credit_i       (64'(gc_credit_balance)),
      .gc_lost_i         (gc_lost_valid),
      .log_valid_i       (err_log_valid),
      .log_ready_o       (err_log_ready),
      .log_i             (err_log),
      .log_overflow_i    (err_log_overflow),
      .host_unit_placed_i(host_unit_placed),
      .stream_unit_placed_i(stream_unit_placed),
      .nand_units_programmed_i(nand_units_programmed),
      .tbl_req_valid_o   (tbl_req_valid),
      .tbl_req_ready_i   (tbl_req_ready),
      .tbl_req_o         (tbl_req),
      .tbl_rsp_valid_i   (tbl_rsp_valid),
      .tbl_rsp_i         (tbl_rsp),
      .map_req_valid_o   (map_req_valid[MapPortRegs]),
      .map_req_ready_i   (map_req_ready[MapPortRegs]),
      .map_req_o         (map_req[MapPortRegs]),
      .map_rsp_valid_i   (map_rsp_valid[MapPortRegs]),
      .map_rsp_ready_o   (map_rsp_ready[MapPortRegs]),
      .map_rsp_i         (map_rsp[MapPortRegs]),
      .dir_req_valid_o   (dir_req_valid),
      .dir_req_ready_i   (dir_req_ready),
      .dir_req_write_o   (dir_req_write),
      .dir_req_index_o   (dir_req_index),
      .dir_req_wdata_o   (dir_req_wdata),
      .dir_rsp_valid_i   (dir_rsp_valid),
      .dir_rsp_ready_o   (dir_rsp_ready),
      .dir_rsp_i         (dir_rsp)
  );

  // Intake and hazard table
  aqf_intake u_intake (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .host_open_i        (host_open && ports_open),
      .host_cmd_valid_i   (host_cmd_valid_i),
      .host_cmd_ready_o   (host_cmd_ready_o),
      .host_cmd_i         (host_cmd_i),
      .whandle_valid_i    (buf_whandle_valid_i),
      .whandle_ready_o    (buf_whandle_ready_o),
      .whandle_i          (buf_whandle_i),
      .host_cpl_valid_o   (host_cpl_valid_o),
      .host_cpl_ready_i   (host_cpl_ready_i),
      .host_cpl_o         (host_cpl_o),
      .host_cpl_place_o   (host_cpl_place),
      .rd_map_valid_o     (read_lookup_valid),
      .rd_map_ready_i     (read_lookup_ready),
      .rd_map_o           (read_lookup),
      .trim_map_valid_o   (map_req_valid[MapPortTrim]),
      .trim_map_ready_i   (map_req_ready[MapPortTrim]),
      .trim_map_o         (map_req[MapPortTrim]),
      .trim_rsp_valid_i   (map_rsp_valid[MapPortTrim]),
      .trim_rsp_ready_o   (map_rsp_ready[MapPortTrim]),
      .trim_rsp_i         (map_rsp[MapPortTrim]),
      .wr_unit_valid_o    (host_unit_valid),
      .wr_unit_ready_i    (host_unit_ready),
      .wr_unit_o          (host_unit),
      .wr_rsp_valid_i     (write_rsp_valid),
      .wr_rsp_ready_o     (write_rsp_ready),
      .wr_rsp_i           (write_rsp),
      .fence_valid_o      (fence_valid),
      .fence_ready_i      (fence_ready),
      .fence_tag_o        (fence_tag),
      .fence_done_valid_i (fence_done_valid),
      .fence_done_ready_o (fence_done_ready),
      .fence_done_tag_i   (fence_done_tag),
      .fence_done_lost_i  (fence_done_lost),
      .unit_done_valid_i  (unit_done_valid),
      .unit_done_ready_o  (unit_done_ready),
      .unit_done_i        (unit_done),
      .seq_load_valid_i   (seq_load_valid),
      .seq_load_i         (seq_load),
      .seq_next_o         (seq_next),
      .idle_o             (intake_idle)
  );

  // Map engine of the variant
  if (!VariantC) begin : g_map_dram
    aqf_map_dram u_map (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .cfg_i          (cfg),
        .init_done_o    (map_init_done),
        .invalidate_i   (format_start),
        .invalidate_busy_o(map_format_busy),
        .quiesce_i      (quiesce_req),
        .quiesce_done_o (map_quiesce_done),
        .set_full_waits_o(map_set_full_waits),
        .req_valid_i    (map_req_valid),
        .req_ready_o    (map_req_ready),
        .req_i          (map_req),
        .rsp_valid_o    (map_rsp_valid),
        .rsp_ready_i    (map_rsp_ready),
        .rsp_o          (map_rsp),
        .change_valid_o (map_change_valid),
        .change_ready_i (map_change_ready),
        .change_o       (map_change),
        .fatal_o        (map_fatal),
        .err_valid_o    (map_err_valid),
        .err_ready_i    (map_err_ready),
        .err_o          (map_err),
        .m_axi_awvalid_o(m_axi_awvalid_o),
        .m_axi_awready_i(m_axi_awready_i),
        .m_axi_awid_o   (m_axi_awid_o),
        .m_axi_awaddr_o (m_axi_awaddr_o),
        .m_axi_awlen_o  (m_axi_awlen_o),
        .m_axi_awsize_o (m_axi_awsize_o),
        .m_axi_awburst_o(m_axi_awburst_o),
        .m_axi_wvalid_o (m_axi_wvalid_o),
        .m_axi_wready_i (m_axi_wready_i),
        .m_axi_wdata_o  (m_axi_wdata_o),
        .m_axi_wstrb_o  (m_axi_wstrb_o),
        .m_axi_wlast_o  (m_axi_wlast_o),
        .m_axi_bvalid_i (m_axi_bvalid_i),
        .m_axi_bready_o (m_axi_bready_o),
        .m_axi_bid_i    (m_axi_bid_i),
        .m_axi_bresp_i  (m_axi_bresp_i),
        .m_axi_arvalid_o(m_axi_arvalid_o),
        .m_axi_arready_i(m_axi_arready_i),
        .m_axi_arid_o   (m_axi_arid_o),
        .m_axi_araddr_o (m_axi_araddr_o),
        .m_axi_arlen_o  (m_axi_arlen_o),
        .m_axi_arsize_o (m_axi_arsize_o),
        .m_axi_arburst_o(m_axi_arburst_o),
        .m_axi_rvalid_i (m_axi_rvalid_i),
        .m_axi_rready_o (m_axi_rready_o),
        .m_axi_rid_i    (m_axi_rid_i),
        .m_axi_rdata_i  (m_axi_rdata_i),
        .m_axi_rresp_i  (m_axi_rresp_i),
        .m_axi_rlast_i  (m_axi_rlast_i)
    );

    // One change source in /D, the engine's own queue
    assign change_head_valid = {1'b0, map_change_valid};
    assign change_head_taken = {1'b0, map_change_valid && map_change_ready};

    // No directory in /D, where its registers are unmapped
    assign dir_req_ready = 1'b0;
    assign dir_rsp_valid = 1'b0;
    assign dir_rsp       = '0;

    // No map stream in /D
    assign die_req_valid[DiePortMap] = 1'b0;
    assign die_req[DiePortMap]       = '0;
    assign die_cpl_ready[DiePortMap] = 1'b1;
    assign buf_cmd_valid[BufPortMap] = 1'b0;
    assign buf_cmd[BufPortMap]       = '0;
    assign own_ready[HandlePortMap]  = 1'b0;
    assign map_buf_rsp_ready         = 1'b1;
    assign map_unit_valid            = 1'b0;
    assign map_unit                  = '0;
    assign gc_dir_req_ready          = 1'b0;
    assign gc_dir_rsp_valid          = 1'b0;
    assign gc_dir_rsp                = '0;
    assign load_dirty_ready          = 1'b0;
    assign map_unit_placed           = 1'b0;
    assign map_fence_drained         = 1'b1;
    logic unused_map_gc;
    assign unused_map_gc = ^{gc_dir_req_valid, gc_dir_req_page, load_dirty_valid, load_dirty_page,
                             map_quiesce};
  end else begin : g_map_nand
    aqf_core_map_c u_map (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .cfg_i             (cfg),
        .init_done_o       (map_init_done),
        .invalidate_i      (format_start),
        .invalidate_busy_o (map_format_busy),
        .quiesce_i         (map_quiesce),
        .quiesce_done_o    (map_quiesce_done),
        .req_valid_i       (map_req_valid),
        .req_ready_o       (map_req_ready),
        .req_i             (map_req),
        .rsp_valid_o       (map_rsp_valid),
        .rsp_ready_i       (map_rsp_ready),
        .rsp_o             (map_rsp),
        .change_valid_o    (map_change_valid),
        .change_ready_i    (map_change_ready),
        .change_o          (map_change),
        .change_head_valid_o(change_head_valid),
        .change_head_taken_o(change_head_taken),
        .dir_req_valid_i   (dir_req_valid),
        .dir_req_ready_o   (dir_req_ready),
        .dir_req_write_i   (dir_req_write),
        .dir_req_index_i   (dir_req_index),
        .dir_req_wdata_i   (dir_req_wdata),
        .dir_rsp_valid_o   (dir_rsp_valid),
        .dir_rsp_ready_i   (dir_rsp_ready),
        .dir_rsp_o         (dir_rsp),
        .gc_dir_req_valid_i(gc_dir_req_valid),
        .gc_dir_req_ready_o(gc_dir_req_ready),
        .gc_dir_req_page_i (32'(gc_dir_req_page)),
        .gc_dir_rsp_valid_o(gc_dir_rsp_valid),
        .gc_dir_rsp_o      (gc_dir_rsp),
        .load_dirty_valid_i(load_dirty_valid),
        .load_dirty_ready_o(load_dirty_ready),
        .load_dirty_page_i (32'(load_dirty_page)),
        .fence_flip_i      (read_fence_flip),
        .fence_drained_o   (map_fence_drained),
        .own_valid_i       (own_valid[HandlePortMap]),
        .own_ready_o       (own_ready[HandlePortMap]),
        .own_handle_i      (buf_alloc_handle_i),
        .buf_cmd_valid_o   (buf_cmd_valid[BufPortMap]),
        .buf_cmd_ready_i   (buf_cmd_ready[BufPortMap]),
        .buf_cmd_o         (buf_cmd[BufPortMap]),
        .buf_rsp_valid_i   (map_buf_rsp_valid),
        .buf_rsp_ready_o   (map_buf_rsp_ready),
        .buf_rsp_i         (buf_rsp_i),
        .die_req_valid_o   (die_req_valid[DiePortMap]),
        .die_req_ready_i   (die_req_ready[DiePortMap]),
        .die_req_o         (die_req[DiePortMap]),
        .die_cpl_valid_i   (die_cpl_valid[DiePortMap]),
        .die_cpl_ready_o   (die_cpl_ready[DiePortMap]),
        .die_cpl_i         (die_cpl[DiePortMap]),
        .map_unit_valid_o  (map_unit_valid),
        .map_unit_ready_i  (map_unit_ready),
        .map_unit_o        (map_unit),
        .map_placed_valid_i(map_placed_valid),
        .map_placed_i      (map_placed),
        .map_passed_valid_i(map_passed_valid),
        .map_passed_i      (map_passed),
        .map_failed_valid_i(map_failed_valid),
        .map_failed_i      (map_failed),
        .map_release_i     (map_data_release)
    );

    // Map units count as GC units in the pacing
    assign map_unit_placed = stream_unit_placed[StreamMap];

    // No DRAM in /C
    logic unused_axi;
    assign unused_axi = ^{m_axi_awready_i, m_axi_wready_i, m_axi_bvalid_i, m_axi_bid_i,
                          m_axi_bresp_i, m_axi_arready_i, m_axi_rvalid_i, m_axi_rid_i,
                          m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i, map_err_ready};
    assign map_err_valid      = 1'b0;
    assign map_err            = '0;
    assign map_fatal          = 1'b0;
    assign map_set_full_waits = '0;
    assign m_axi_awvalid_o    = 1'b0;
    assign m_axi_awid_o       = '0;
    assign m_axi_awaddr_o     = '0;
    assign m_axi_awlen_o      = '0;
    assign m_axi_awsize_o     = '0;
    assign m_axi_awburst_o    = '0;
    assign m_axi_wvalid_o     = 1'b0;
    assign m_axi_wdata_o      = '0;
    assign m_axi_wstrb_o      = '0;
    assign m_axi_wlast_o      = 1'b0;
    assign m_axi_bready_o     = 1'b0;
    assign m_axi_arvalid_o    = 1'b0;
    assign m_axi_arid_o       = '0;
    assign m_axi_araddr_o     = '0;
    assign m_axi_arlen_o      = '0;
    assign m_axi_arsize_o     = '0;
    assign m_axi_arburst_o    = '0;
    assign m_axi_rready_o     = 1'b0;
  end

  // Read router
  aqf_rdroute u_rdroute (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .lookup_valid_i      (read_lookup_valid),
      .lookup_ready_o      (read_lookup_ready),
      .lookup_i            (read_lookup),
      .map_req_valid_o     (map_req_valid[MapPortHostRead]),
      .map_req_ready_i     (map_req_ready[MapPortHostRead]),
      .map_req_o           (map_req[MapPortHostRead]),
      .map_rsp_valid_i     (map_rsp_valid[MapPortHostRead]),
      .map_rsp_ready_o     (map_rsp_ready[MapPortHostRead]),
      .map_rsp_i           (map_rsp[MapPortHostRead]),
      .pend_lookup_valid_o (pend_lookup_valid),
      .pend_lookup_ready_i (pend_lookup_ready),
      .pend_lookup_o       (pend_lookup),
      .pend_result_valid_i (pend_result_valid),
      .pend_result_ready_o (pend_result_ready),
      .pend_result_i       (pend_result),
      .die_req_valid_o     (die_req_valid[DiePortHostRead]),
      .die_req_ready_i     (die_req_ready[DiePortHostRead]),
      .die_req_o           (die_req[DiePortHostRead]),
      .die_cpl_valid_i     (die_cpl_valid[DiePortHostRead]),
      .die_cpl_ready_o     (die_cpl_ready[DiePortHostRead]),
      .die_cpl_i           (die_cpl[DiePortHostRead]),
      .buf_cmd_valid_o     (buf_cmd_valid[BufPortRead]),
      .buf_cmd_ready_i     (buf_cmd_ready[BufPortRead]),
      .buf_cmd_o           (buf_cmd[BufPortRead]),
      .buf_done_valid_i    (buf_done_valid),
      .buf_done_ready_o    (buf_done_ready),
      .buf_done_i          (buf_rsp_i),
      .unit_done_valid_o   (unit_done_valid),
      .unit_done_ready_i   (unit_done_ready),
      .unit_done_o         (unit_done),
      .fence_flip_i        (read_fence_flip),
      .fence_drained_o     (read_fence_drained),
      .drain_flip_i        (lookup_drain_flip),
      .drain_done_o        (lookup_drain_done)
  );

  // Host units that find no superblock after a fatal AXI error
  aqf_core_fatal_drop u_fatal_drop (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .drop_i         (host_drop),
      .unit_valid_i   (host_unit_valid),
      .unit_ready_o   (host_unit_ready),
      .unit_i         (host_unit),
      .alloc_valid_o  (alloc_unit_valid),
      .alloc_ready_i  (alloc_unit_ready),
      .buf_cmd_valid_o(buf_cmd_valid[BufPortDrop]),
      .buf_cmd_ready_i(buf_cmd_ready[BufPortDrop]),
      .buf_cmd_o      (buf_cmd[BufPortDrop]),
      .map_rsp_valid_i(map_rsp_valid[MapPortHostWrite]),
      .map_rsp_ready_o(map_rsp_ready[MapPortHostWrite]),
      .map_rsp_i      (map_rsp[MapPortHostWrite]),
      .wr_rsp_valid_o (write_rsp_valid),
      .wr_rsp_ready_i (write_rsp_ready),
      .wr_rsp_o       (write_rsp)
  );

  // The pacing credit charges a host unit in the cycle the allocator takes it
  assign host_unit_taken = alloc_unit_valid && alloc_unit_ready;

  // Write allocator
  aqf_alloc u_alloc (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .init_done_o         (alloc_init_done),
      .idle_o              (alloc_idle),
      .host_unit_valid_i   (alloc_unit_valid),
      .host_unit_ready_o   (alloc_unit_ready),
      .host_unit_i         (host_unit),
      .gc_unit_valid_i     (gc_unit_valid),
      .gc_unit_ready_o     (gc_unit_ready),
      .gc_unit_i           (gc_unit),
      .host_pace_ok_i      (host_pace_ok),
      .free_count_i        (free_count),
      .fatal_i             (fatal),
      .host_drop_o         (host_drop),
      .gc_drop_o           (gc_drop),
      .host_placed_o       (host_unit_placed),
      .gc_placed_o         (gc_unit_placed),
      .stream_placed_o     (stream_unit_placed),
      .nand_programmed_o   (nand_units_programmed),
      .gc_durable_o        (gc_durable),
      .gc_placed_total_o   (gc_placed_total),
      .host_map_valid_o    (map_req_valid[MapPortHostWrite]),
      .host_map_ready_i    (map_req_ready[MapPortHostWrite]),
      .host_map_o          (map_req[MapPortHostWrite]),
      .gc_map_valid_o      (map_req_valid[MapPortGcPlace]),
      .gc_map_ready_i      (map_req_ready[MapPortGcPlace]),
      .gc_map_o            (map_req[MapPortGcPlace]),
      .fence_valid_i       (fence_valid),
      .fence_ready_o       (fence_ready),
      .fence_tag_i         (fence_tag),
      .fence_done_valid_o  (fence_done_valid),
      .fence_done_ready_i  (fence_done_ready),
      .fence_done_tag_o    (fence_done_tag),
      .fence_done_lost_o   (fence_done_lost),
      .sb_req_valid_o      (sb_req_valid),
      .sb_req_ready_i      (sb_req_ready),
      .sb_req_stream_o     (sb_req_stream),
      .sb_grant_valid_i    (sb_grant_valid),
      .sb_grant_ready_o    (sb_grant_ready),
      .sb_grant_i          (sb_grant),
      .sb_closed_valid_o   (alloc_closed_valid),
      .sb_closed_ready_i   (alloc_closed_ready),
      .sb_closed_o         (alloc_closed),
      .err_map_valid_o     (err_map_valid),
      .err_map_ready_i     (err_map_ready),
      .err_map_o           (err_map),
      .fail_valid_o        (err_fail_valid),
      .fail_ready_i        (err_fail_ready),
      .fail_stream_o       (err_fail_stream),
      .fail_die_o          (err_fail_die),
      .fail_slot_o         (err_fail_slot),
      .fail_superblock_o   (err_fail_superblock),
      .fail_page_o         (err_fail_page),
      .fail_summary_o      (err_fail_summary),
      .fail_planes_o       (err_fail_planes),
      .fail_defer_i        (err_fail_defer),
      .clear_valid_i       (err_clear_valid),
      .clear_ready_o       (err_clear_ready),
      .clear_stream_i      (err_clear_stream),
      .clear_superblock_i  (err_clear_superblock),
      .clear_die_i         (err_clear_die),
      .clear_planes_i      (err_clear_planes),
      .clear_table_ok_o    (err_clear_table_ok),
      .clear_handles_o     (err_clear_handles),
      .clear_extent_o      (err_clear_extent),
      .reissue_valid_i     (err_reissue_valid),
      .reissue_ready_o     (err_reissue_ready),
      .reissue_stream_i    (err_reissue_stream),
      .reissue_die_i       (err_reissue_die),
      .reissue_slot_i      (err_reissue_slot),
      .reissue_done_valid_o(err_reissue_done_valid),
      .reissue_done_ready_i(err_reissue_done_ready),
      .reissue_handles_o   (err_reissue_handles),
      .query_stream_i      (err_query_stream),
      .query_die_i         (err_query_die),
      .query_superblock_i  (err_query_superblock),
      .query_planes_i      (err_query_planes),
      .query_busy_o        (err_query_busy),
      .take_valid_i        (err_take_valid),
      .take_ready_o        (err_take_ready),
      .take_stream_i       (err_take_stream),
      .take_die_i          (err_take_die),
      .take_superblock_i   (err_take_superblock),
      .take_planes_i       (err_take_planes),
      .take_done_valid_o   (err_take_done_valid),
      .take_done_ready_i   (err_take_done_ready),
      .take_summary_o      (err_take_summary),
      .take_handles_o      (err_take_handles),
      .drain_flip_o        (lookup_drain_flip),
      .drain_done_i        (lookup_drain_done),
      .prog_req_valid_o    (die_req_valid[DiePortProgram]),
      .prog_req_ready_i    (die_req_ready[DiePortProgram]),
      .prog_req_o          (die_req[DiePortProgram]),
      .prog_cpl_valid_i    (die_cpl_valid[DiePortProgram]),
      .prog_cpl_ready_o    (die_cpl_ready[DiePortProgram]),
      .prog_cpl_i          (die_cpl[DiePortProgram]),
      .pend_rd_en_i        (pend_rd_en),
      .pend_rd_addr_i      (pend_rd_addr),
      .pend_rd_data_o      (pend_rd_data),
      .pend_lookup_valid_i (pend_lookup_valid),
      .pend_lookup_ready_o (pend_lookup_ready),
      .pend_lookup_i       (pend_lookup),
      .pend_result_valid_o (pend_result_valid),
      .pend_result_ready_i (pend_result_ready),
      .pend_result_o       (pend_result),
      .buf_cmd_valid_o     (buf_cmd_valid[BufPortAlloc]),
      .buf_cmd_ready_i     (buf_cmd_ready[BufPortAlloc]),
      .buf_cmd_o           (buf_cmd[BufPortAlloc]),
      .own_valid_i         (own_valid[HandlePortAlloc]),
      .own_ready_o         (own_ready[HandlePortAlloc]),
      .own_handle_i        (buf_alloc_handle_i),
      .gc_data_release_o   (gc_data_release),
      .map_unit_valid_i    (map_unit_valid),
      .map_unit_ready_o    (map_unit_ready),
      .map_unit_i          (map_unit),
      .map_pad_i           (quiesce_req),
      .map_placed_valid_o  (map_placed_valid),
      .map_placed_o        (map_placed),
      .map_passed_valid_o  (map_passed_valid),
      .map_passed_o        (map_passed),
      .map_failed_valid_o  (map_failed_valid),
      .map_failed_o        (map_failed),
      .map_data_release_o  (map_data_release)
  );

  // Block manager
  // Map victims between the block manager and GC (/C)
  logic              map_victim_req_valid;
  logic              map_victim_req_ready;
  logic              map_victim_valid;
  logic              map_victim_ready;
  victim_t           map_victim;
  logic              map_victim_zero;
  superblock_count_t map_closed_count;

  // GC erases wait for the map changes queued ahead of them, because the
  // victim's last decrements can still be behind its last swap results.
  aqf_core_erase_hold #(
      .Sources(2),
      .Depth  (VariantC ? aqf_mapc_pkg::ChangeDepth : aqf_map_pkg::ChangeDepth)
  ) u_erase_hold (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .change_valid_i(change_head_valid),
      .change_taken_i(change_head_taken),
      .erase_valid_i (gc_erase_valid),
      .erase_ready_o (gc_erase_ready),
      .erase_i       (gc_erase),
      .erase_valid_o (erase_valid),
      .erase_ready_i (erase_ready),
      .erase_o       (erase)
  );

  aqf_blkmgr u_blkmgr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .fatal_i            (fatal),
      .init_done_o        (blkmgr_init_done),
      .format_start_i     (format_start),
      .format_erase_i     (format_erase),
      .format_busy_o      (blkmgr_format_busy),
      .formatted_o        (blkmgr_formatted),
      .change_valid_i     (map_change_valid),
      .change_ready_o     (map_change_ready),
      .change_i           (map_change),
      .sb_req_valid_i     (sb_req_valid),
      .sb_req_ready_o     (sb_req_ready),
      .sb_req_stream_i    (sb_req_stream),
      .sb_grant_valid_o   (sb_grant_valid),
      .sb_grant_ready_i   (sb_grant_ready),
      .sb_grant_o         (sb_grant),
      .sb_closed_valid_i  (sb_closed_valid),
      .sb_closed_ready_o  (sb_closed_ready),
      .sb_closed_i        (sb_closed),
      .free_count_o       (free_count),
      .erase_min_o        (erase_min),
      .closed_any_o       (closed_any),
      .erase_max_o        (erase_max),
      .victim_req_valid_i (victim_req_valid),
      .victim_req_ready_o (victim_req_ready),
      .victim_valid_o     (victim_valid),
      .victim_ready_i     (victim_ready),
      .victim_o           (victim),
      .map_victim_req_valid_i(map_victim_req_valid),
      .map_victim_req_ready_o(map_victim_req_ready),
      .map_victim_valid_o (map_victim_valid),
      .map_victim_ready_i (map_victim_ready),
      .map_victim_o       (map_victim),
      .map_victim_zero_o  (map_victim_zero),
      .map_closed_count_o (map_closed_count),
      .erase_req_valid_i  (erase_valid),
      .erase_req_ready_o  (erase_ready),
      .erase_req_i        (erase),
      .erase_done_valid_o (gc_erase_done_valid),
      .erase_done_ready_i (gc_erase_done_ready),
      .erase_done_o       (gc_erase_done),
      .erase_refused_o    (erase_refused),
      .erase_fail_valid_o (erase_fail_valid),
      .erase_fail_o       (erase_fail),
      .die_req_valid_o    (die_req_valid[DiePortErase]),
      .die_req_ready_i    (die_req_ready[DiePortErase]),
      .die_req_o          (die_req[DiePortErase]),
      .die_cpl_valid_i    (die_cpl_valid[DiePortErase]),
      .die_cpl_ready_o    (die_cpl_ready[DiePortErase]),
      .die_cpl_i          (die_cpl[DiePortErase]),
      .retire_valid_i     (retire_valid),
      .retire_ready_o     (retire_ready),
      .retire_i           (retire),
      .tbl_req_valid_i    (tbl_req_valid),
      .tbl_req_ready_o    (tbl_req_ready),
      .tbl_req_i          (tbl_req),
      .tbl_rsp_valid_o    (tbl_rsp_valid),
      .tbl_rsp_o          (tbl_rsp)
  );

  // Die scheduler and flash channels
  aqf_diesched #(
      .Ports  (DiePorts),
      .MapPort(DiePortMap)
  ) u_diesched (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .free_count_i   (free_count),
      .init_done_o    (diesched_init_done),
      .drained_o      (drained),
      .req_valid_i    (die_req_valid),
      .req_ready_o    (die_req_ready),
      .req_i          (die_req),
      .cpl_valid_o    (die_cpl_valid),
      .cpl_ready_i    (die_cpl_ready),
      .cpl_o          (die_cpl),
      .pend_rd_en_o   (pend_rd_en),
      .pend_rd_addr_o (pend_rd_addr),
      .pend_rd_data_i (pend_rd_data),
      .fcmd_valid_o   (fcmd_valid_o),
      .fcmd_ready_i   (fcmd_ready_i),
      .fcmd_o         (fcmd_o),
      .fcpl_valid_i   (fcpl_valid),
      .fcpl_ready_o   (fcpl_ready),
      .fcpl_i         (fcpl_i),
      .fch_idle_i     (fch_idle_i),
      .flash_halt_o   (flash_halt_o)
  );

  // GC engine
  // GC asks the /C map engine to write everything back while a map victim
  // waits for its last pages
  assign map_quiesce = quiesce_req || map_flush;

  // In /C the segment loads of the map engine join the read fence
  assign gc_fence_drained = read_fence_drained && map_fence_drained;

  aqf_gc u_gc (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .free_count_i        (free_count),
      .enable_i            (blkmgr_formatted),
      .hold_i              (gc_hold),
      .scrub_hold_i        (quiesced),
      .stop_i              (fatal),
      .format_i            (format_start),
      .host_offered_i      (alloc_unit_valid),
      .quiet_o             (gc_quiet),
      .victim_req_valid_o  (victim_req_valid),
      .victim_req_ready_i  (victim_req_ready),
      .victim_valid_i      (victim_valid),
      .victim_ready_o      (victim_ready),
      .victim_i            (victim),
      .victim_avail_i      (closed_any),
      .map_closed_count_i    (map_closed_count),
      .map_victim_req_valid_o(map_victim_req_valid),
      .map_victim_req_ready_i(map_victim_req_ready),
      .map_victim_valid_i    (map_victim_valid),
      .map_victim_ready_o    (map_victim_ready),
      .map_victim_i          (map_victim),
      .map_victim_zero_i     (map_victim_zero),
      .dir_req_valid_o       (gc_dir_req_valid),
      .dir_req_ready_i       (gc_dir_req_ready),
      .dir_req_page_o        (gc_dir_req_page),
      .dir_rsp_valid_i       (gc_dir_rsp_valid),
      .dir_rsp_i             (gc_dir_rsp),
      .load_dirty_valid_o    (load_dirty_valid),
      .load_dirty_ready_i    (load_dirty_ready),
      .load_dirty_page_o     (load_dirty_page),
      .map_placed_i          (map_unit_placed),
      .map_flush_o           (map_flush),
      .erase_req_valid_o   (gc_erase_valid),
      .erase_req_ready_i   (gc_erase_ready),
      .erase_req_o         (gc_erase),
      .erase_done_valid_i  (gc_erase_done_valid),
      .erase_done_ready_o  (gc_erase_done_ready),
      .erase_done_i        (gc_erase_done),
      .die_req_valid_o     (die_req_valid[DiePortGcRead]),
      .die_req_ready_i     (die_req_ready[DiePortGcRead]),
      .die_req_o           (die_req[DiePortGcRead]),
      .die_cpl_valid_i     (die_cpl_valid[DiePortGcRead]),
      .die_cpl_ready_o     (die_cpl_ready[DiePortGcRead]),
      .die_cpl_i           (die_cpl[DiePortGcRead]),
      .map_req_valid_o     (map_req_valid[MapPortGcCheck]),
      .map_req_ready_i     (map_req_ready[MapPortGcCheck]),
      .map_req_o           (map_req[MapPortGcCheck]),
      .map_rsp_valid_i     (map_rsp_valid[MapPortGcCheck]),
      .map_rsp_ready_o     (map_rsp_ready[MapPortGcCheck]),
      .map_rsp_i           (map_rsp[MapPortGcCheck]),
      .place_rsp_valid_i   (map_rsp_valid[MapPortGcPlace]),
      .place_rsp_ready_o   (map_rsp_ready[MapPortGcPlace]),
      .place_rsp_i         (map_rsp[MapPortGcPlace]),
      .gc_unit_valid_o     (gc_unit_valid),
      .gc_unit_ready_i     (gc_unit_ready),
      .gc_drop_i           (gc_drop),
      .gc_unit_o           (gc_unit),
      .host_pace_ok_o      (host_pace_ok),
      .host_taken_i        (host_unit_taken),
      .gc_placed_i         (gc_unit_placed),
      .gc_durable_i        (gc_durable),
      .gc_placed_total_i   (gc_placed_total),
      .read_fence_flip_o   (read_fence_flip),
      .read_fence_drained_i(gc_fence_drained),
      .buf_cmd_valid_o     (buf_cmd_valid[BufPortGc]),
      .buf_cmd_ready_i     (buf_cmd_ready[BufPortGc]),
      .buf_cmd_o           (buf_cmd[BufPortGc]),
      .buf_rsp_valid_i     (gc_buf_rsp_valid),
      .buf_rsp_ready_o     (gc_buf_rsp_ready),
      .buf_rsp_i           (buf_rsp_i),
      .own_valid_i         (own_valid[HandlePortGc]),
      .own_ready_o         (own_ready[HandlePortGc]),
      .own_handle_i        (buf_alloc_handle_i),
      .gc_data_release_i   (gc_data_release),
      .gc_active_o         (gc_active),
      .victim_valid_count_o(gc_victim_valid),
      .victim_units_o      (gc_victim_units),
      .credit_balance_o    (gc_credit_balance),
      .lost_valid_o        (gc_lost_valid),
      .lost_pua_o          (gc_lost_pua),
      .lost_lpn_o          (gc_lost_lpn),
      .scrub_valid_i       (scrub_valid),
      .scrub_ready_o       (scrub_ready),
      .scrub_superblock_i  (scrub_superblock),
      .scrub_die_i         (scrub_die),
      .scrub_planes_i      (scrub_planes),
      .scrub_handles_i     (scrub_handles),
      .scrub_pages_i       (scrub_pages),
      .scrub_done_o        (scrub_done)
  );

  // Error handler
  aqf_errhdl u_errhdl (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .fail_valid_i        (err_fail_valid),
      .fail_ready_o        (err_fail_ready),
      .fail_stream_i       (err_fail_stream),
      .fail_die_i          (err_fail_die),
      .fail_slot_i         (err_fail_slot),
      .fail_superblock_i   (err_fail_superblock),
      .fail_page_i         (err_fail_page),
      .fail_summary_i      (err_fail_summary),
      .fail_planes_i       (err_fail_planes),
      .fail_defer_o        (err_fail_defer),
      .clear_valid_o       (err_clear_valid),
      .clear_ready_i       (err_clear_ready),
      .clear_stream_o      (err_clear_stream),
      .clear_superblock_o  (err_clear_superblock),
      .clear_die_o         (err_clear_die),
      .clear_planes_o      (err_clear_planes),
      .clear_table_ok_i    (err_clear_table_ok),
      .clear_handles_i     (err_clear_handles),
      .clear_extent_i      (err_clear_extent),
      .reissue_valid_o     (err_reissue_valid),
      .reissue_ready_i     (err_reissue_ready),
      .reissue_stream_o    (err_reissue_stream),
      .reissue_die_o       (err_reissue_die),
      .reissue_slot_o      (err_reissue_slot),
      .reissue_done_valid_i(err_reissue_done_valid),
      .reissue_done_ready_o(err_reissue_done_ready),
      .reissue_handles_i   (err_reissue_handles),
      .query_stream_o      (err_query_stream),
      .query_die_o         (err_query_die),
      .query_superblock_o  (err_query_superblock),
      .query_planes_o      (err_query_planes),
      .query_busy_i        (err_query_busy),
      .take_valid_o        (err_take_valid),
      .take_ready_i        (err_take_ready),
      .take_stream_o       (err_take_stream),
      .take_die_o          (err_take_die),
      .take_superblock_o   (err_take_superblock),
      .take_planes_o       (err_take_planes),
      .take_done_valid_i   (err_take_done_valid),
      .take_done_ready_o   (err_take_done_ready),
      .take_summary_i      (err_take_summary),
      .take_handles_i      (err_take_handles),
      .alloc_map_valid_i   (err_map_valid),
      .alloc_map_ready_o   (err_map_ready),
      .alloc_map_i         (err_map),
      .map_req_valid_o     (map_req_valid[MapPortError]),
      .map_req_ready_i     (map_req_ready[MapPortError]),
      .map_req_o           (map_req[MapPortError]),
      .map_rsp_valid_i     (map_rsp_valid[MapPortError]),
      .map_rsp_ready_o     (map_rsp_ready[MapPortError]),
      .map_rsp_i           (map_rsp[MapPortError]),
      .scrub_valid_o       (scrub_valid),
      .scrub_ready_i       (scrub_ready),
      .scrub_superblock_o  (scrub_superblock),
      .scrub_die_o         (scrub_die),
      .scrub_planes_o      (scrub_planes),
      .scrub_handles_o     (scrub_handles),
      .scrub_pages_o       (scrub_pages),
      .scrub_done_i        (scrub_done),
      .retire_valid_o      (retire_valid),
      .retire_ready_i      (retire_ready),
      .retire_o            (retire),
      .closed_valid_i      (alloc_closed_valid),
      .closed_ready_o      (alloc_closed_ready),
      .closed_i            (alloc_closed),
      .closed_valid_o      (sb_closed_valid),
      .closed_ready_i      (sb_closed_ready),
      .closed_o            (sb_closed),
      .erase_fail_valid_i  (erase_fail_valid),
      .erase_fail_i        (erase_fail),
      .lost_valid_i        (gc_lost_valid),
      .lost_pua_i          (gc_lost_pua),
      .lost_lpn_i          (gc_lost_lpn),
      .host_error_valid_i  (host_cpl_valid_o && host_cpl_ready_i &&
                            (host_cpl_o.status == CplUncorrectable)),
      .host_error_lpn_i    (host_cpl_o.lpn),
      .host_error_place_i  (host_cpl_place),
      .map_err_valid_i     (map_err_valid),
      .map_err_ready_o     (map_err_ready),
      .map_err_i           (map_err),
      .log_valid_o         (err_log_valid),
      .log_ready_i         (err_log_ready),
      .log_o               (err_log),
      .log_overflow_o      (err_log_overflow),
      .idle_o              (errhdl_idle)
  );

  // Buffer commands, one ordered stream, and the routing of the answers
  aqf_core_bufcmd #(
      .Ports(BufPorts)
  ) u_bufcmd (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .cmd_valid_i    (buf_cmd_valid),
      .cmd_ready_o    (buf_cmd_ready),
      .cmd_i          (buf_cmd),
      .buf_cmd_valid_o(buf_cmd_valid_o),
      .buf_cmd_ready_i(buf_cmd_ready_i),
      .buf_cmd_o      (buf_cmd_o),
      .buf_rsp_valid_i(buf_rsp_valid),
      .buf_rsp_ready_o(buf_rsp_ready),
      .buf_rsp_i      (buf_rsp_i),
      .done_valid_o   (buf_done_valid),
      .done_ready_i   (buf_done_ready),
      .gc_rsp_valid_o (gc_buf_rsp_valid),
      .gc_rsp_ready_i (gc_buf_rsp_ready),
      .map_rsp_valid_o(map_buf_rsp_valid),
      .map_rsp_ready_i(map_buf_rsp_ready)
  );

  // Owned handles go to the first consumer that asks, in port order
  always_comb begin
    own_valid = '0;
    buf_alloc_ready_o = 1'b0;
    for (int unsigned port = 0; port < HandlePorts; port++) begin
      if (!buf_alloc_ready_o && own_ready[port]) begin
        own_valid[port] = buf_alloc_valid_i;
        buf_alloc_ready_o = 1'b1;
      end
    end
  end

  `AQF_ASSERT_KNOWN(core_host_cmd_ready_known, host_cmd_ready_o, clk_i, rst_n)
  `AQF_ASSERT_KNOWN(core_host_cpl_valid_known, host_cpl_valid_o, clk_i, rst_n)
  `AQF_ASSERT_KNOWN(core_buf_cmd_valid_known, buf_cmd_valid_o, clk_i, rst_n)
  `AQF_ASSERT_KNOWN(core_fcmd_valid_known, fcmd_valid_o, clk_i, rst_n)
  `AQF_ASSERT(core_no_erase_refused, !erase_refused, clk_i, rst_n)

  // An erase offered to the block manager has no decrement of its own
  // superblock waiting at the change input
  `AQF_ASSERT(core_erase_behind_changes,
              (erase_valid && map_change_valid && entry_is_pua(map_change.old_entry)) |->
                  (entry_to_pua(map_change.old_entry).superblock != erase), clk_i, rst_n)
  `AQF_ASSERT(core_closed_before_open, !ports_open |-> !host_cmd_ready_o, clk_i, rst_n)

endmodule
