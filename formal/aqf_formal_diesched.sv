// Die scheduler harness: abstract sequencer per channel and one watched host read

module aqf_formal_diesched
  import aqf_pkg::*;
  import aqf_diesched_pkg::*;
#(
    parameter int unsigned SuspendLatency = 3,
    parameter int unsigned ResumeLatency = 3,
    parameter int unsigned MaxProgramBeats = 2,
    parameter int unsigned ReadBound = 40
) (
    input logic clk_i,
    input logic rst_ni,

    // Constants, sampled while in reset
    input logic [1:0] hold_i,
    input logic [2:0] hold_last_i,
    input logic [3:0] erase_age_i,

    // Requesters
    input logic              [4:0] offer_i,
    input die_req_t                offer_req_i [       5],
    input superblock_count_t       free_count_i,
    input logic                    watch_i,
    input pending_unit_t           pend_data_i [Channels],

    // Sequencer choices, per channel
    input logic            [Channels-1:0] cpl_start_i,
    input die_in_channel_t                cpl_die_i   [Channels],
    input logic            [         1:0] cpl_kind_i  [Channels],
    input flash_status_e                  cpl_status_i[Channels],

    // Observation for the concurrent checks of the testbench
    output logic watch_start_o,
    output logic watched_o,
    output logic watched_issued_o,
    output logic suspend_issue_o,
    output logic [2:0] suspend_count_o,
    output logic conflict_o,
    output logic window_other_read_o,
    output logic invariant_broken_o
);

  localparam int unsigned Ports = 5;
  localparam int unsigned AgeWidth = 8;
  localparam int unsigned CountBits = 3;

  typedef enum logic [1:0] {
    OpRunning    = 2'd0,
    OpSuspending = 2'd1,
    OpSuspended  = 2'd2,
    OpResuming   = 2'd3
  } op_state_e;

  // Design under test
  cfg_t                         cfg;
  logic          [   Ports-1:0] req_valid;
  logic          [   Ports-1:0] req_ready;
  die_req_t                     req          [   Ports];
  logic          [   Ports-1:0] cpl_valid;
  die_cpl_t                     cpl          [   Ports];
  logic          [Channels-1:0] pend_rd_en;
  pending_addr_t                pend_rd_addr [Channels];
  logic          [Channels-1:0] fcmd_valid;
  flash_beat_t                  fcmd         [Channels];
  logic          [Channels-1:0] fcpl_valid_q;
  logic          [Channels-1:0] fcpl_ready;
  flash_cpl_t                   fcpl_q       [Channels];
  logic          [Channels-1:0] fch_idle;
  logic                         flash_halt;
  logic                         init_done;
  logic                         drained;

  logic          [         1:0] hold_q;
  logic          [         2:0] hold_last_q;
  logic          [         3:0] erase_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q      <= hold_i;
      hold_last_q <= hold_last_i;
      erase_age_q <= erase_age_i;
    end
  end

  always_comb begin
    cfg                   = '0;
    cfg.suspend_hold      = 16'(hold_q);
    cfg.suspend_hold_last = 16'(hold_last_q);
    cfg.erase_age_limit   = 32'(erase_age_q);
    cfg.gc_start          = superblock_count_t'(4);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  aqf_diesched u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg),
      .free_count_i  (free_count_i),
      .init_done_o   (init_done),
      .drained_o     (drained),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_i         (req),
      .cpl_valid_o   (cpl_valid),
      .cpl_ready_i   ('1),
      .cpl_o         (cpl),
      .pend_rd_en_o  (pend_rd_en),
      .pend_rd_addr_o(pend_rd_addr),
      .pend_rd_data_i(pend_data_i),
      .fcmd_valid_o  (fcmd_valid),
      .fcmd_ready_i  ('1),
      .fcmd_o        (fcmd),
      .fcpl_valid_i  (fcpl_valid_q),
      .fcpl_ready_o  (fcpl_ready),
      .fcpl_i        (fcpl_q),
      .fch_idle_i    (fch_idle),
      .flash_halt_o  (flash_halt)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Requesters. Port 0 sends host reads only, and only host reads go to the
  // host, so a unit beat with to_host set names a host read. A host read
  // carries its own count in handle, which lets the sequencer recognise it.
  logic [15:0] sent_q[Ports];

  for (genvar p = 0; p < Ports; p++) begin : g_port
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_valid[p] <= 1'b0;
        req[p]       <= '0;
        sent_q[p]    <= '0;
      end else begin
        if (req_valid[p] && req_ready[p]) begin
          req_valid[p] <= 1'b0;
          sent_q[p]    <= sent_q[p] + 1'b1;
        end else if (!req_valid[p] && offer_i[p]) begin
          req_valid[p] <= 1'b1;
          req[p]       <= offer_req_i[p];
          if (p == 0) begin
            req[p].cls <= ClassHostRead;
          end else if (offer_req_i[p].cls inside {ClassHostRead, 3'd5, 3'd6, 3'd7}) begin
            req[p].cls <= ClassGcRead;
          end
          req[p].to_host <= (p == 0);
          req[p].handle  <= sent_q[p];
          req[p].ctx     <= die_ctx_t'({3'(p), sent_q[p]});
          if (offer_req_i[p].count > count_t'(MaxProgramBeats)) begin
            req[p].count <= count_t'(MaxProgramBeats);
          end
        end
      end
    end
  end

  // Abstract sequencer. Each die runs one operation, can suspend a program
  // or erase and run host reads in the window. Completions leave one a
  // cycle per channel, in a free order, except that a suspend or resume is
  // answered within its latency.
  logic                            main_busy_q   [    Dies];
  logic                            main_long_q   [    Dies];
  cmd_id_t                         main_id_q     [    Dies];
  op_state_e                       main_state_q  [    Dies];
  logic            [ AgeWidth-1:0] main_age_q    [    Dies];
  logic            [CountBits-1:0] suspends_q    [    Dies];
  logic                            window_busy_q [    Dies];
  cmd_id_t                         window_id_q   [    Dies];
  logic            [          3:0] host_queued_q [    Dies];

  // Beat parsing per channel
  logic                            unit_wait_q   [Channels];
  count_t                          units_left_q  [Channels];
  logic                            read_wait_q   [Channels];
  logic                            read_window_q [Channels];
  die_in_channel_t                 beat_die_q    [Channels];

  logic                            header        [Channels];
  flash_header_t                   hdr           [Channels];
  die_t                            hdr_die       [Channels];
  logic                            new_op        [Channels];
  logic                            into_window   [Channels];
  logic                            unit_beat     [Channels];
  logic                            host_unit     [Channels];

  logic            [ Channels-1:0] conflict;
  logic            [ Channels-1:0] suspend_over;
  logic            [ Channels-1:0] suspend_issue;
  logic            [ Channels-1:0] window_other;

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      header[c] = fcmd_valid[c] && fcmd[c].header;
      hdr[c] = fcmd[c].hdr;
      hdr_die[c] = die_t'({hdr[c].die, ChannelWidth'(c)});
      new_op[c] = header[c] && (hdr[c].op inside {FlashRead, FlashProgram, FlashErase});
      into_window[c] = main_busy_q[hdr_die[c]] && (main_state_q[hdr_die[c]] == OpSuspended) &&
          !window_busy_q[hdr_die[c]] && (hdr[c].op == FlashRead);
      conflict[c] = new_op[c] && main_busy_q[hdr_die[c]] && !into_window[c];
      suspend_issue[c] = header[c] && (hdr[c].op == FlashSuspend) && main_busy_q[hdr_die[c]] &&
          (main_id_q[hdr_die[c]] == hdr[c].cmd_id);
      suspend_over[c] = suspend_issue[c] && (suspends_q[hdr_die[c]] >= CountBits'(SuspendLimit));
      unit_beat[c] = fcmd_valid[c] && !fcmd[c].header && read_wait_q[c];
      host_unit[c] = unit_beat[c] && fcmd[c].unit.to_host;
      window_other[c] = unit_beat[c] && read_window_q[c] && !fcmd[c].unit.to_host;
    end
  end

  // Completion choice per channel
  logic             cpl_fire[Channels];
  die_t             cpl_die [Channels];
  flash_cpl_t       cpl_next[Channels];
  logic       [1:0] cpl_kind[Channels];

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      die_t forced_die;
      logic forced;
      forced     = 1'b0;
      forced_die = '0;
      for (int k = DiesPerChannel - 1; k >= 0; k--) begin
        die_t d;
        d = die_t'({die_in_channel_t'(k), ChannelWidth'(c)});
        if (main_busy_q[d] && (main_state_q[d] inside {OpSuspending, OpResuming}) &&
            (main_age_q[d] >= AgeWidth'((main_state_q[d] == OpSuspending) ?
                                         SuspendLatency - 1 : ResumeLatency - 1))) begin
          forced     = 1'b1;
          forced_die = d;
        end
      end
      cpl_die[c] = forced ? forced_die : die_t'({cpl_die_i[c], ChannelWidth'(c)});
      cpl_kind[c] = forced ? 2'd1 : cpl_kind_i[c];
      cpl_next[c] = '0;
      cpl_next[c].die = cpl_die[c][DieWidth-1:ChannelWidth];
      cpl_fire[c] = 1'b0;
      if (!fcpl_valid_q[c] || fcpl_ready[c]) begin
        unique case (cpl_kind[c])
          // Window read ends
          2'd0: begin
            cpl_fire[c] = window_busy_q[cpl_die[c]] && cpl_start_i[c];
            cpl_next[c].cmd_id = window_id_q[cpl_die[c]];
            cpl_next[c].status = (cpl_status_i[c] == FlashUncorrectable) ? FlashUncorrectable :
                FlashPass;
          end
          // Suspend or resume answered
          2'd1: begin
            cpl_fire[c] = main_busy_q[cpl_die[c]] &&
                (main_state_q[cpl_die[c]] inside {OpSuspending, OpResuming}) &&
                (cpl_start_i[c] || forced);
            cpl_next[c].cmd_id = main_id_q[cpl_die[c]];
            cpl_next[c].status = (main_state_q[cpl_die[c]] == OpSuspending) ? FlashSuspended :
                FlashResumed;
          end
          // Operation ends, dropping a suspend on its way
          default: begin
            cpl_fire[c] = main_busy_q[cpl_die[c]] && cpl_start_i[c] && !forced &&
                (main_state_q[cpl_die[c]] inside {OpRunning, OpSuspending}) &&
                !window_busy_q[cpl_die[c]];
            cpl_next[c].cmd_id = main_id_q[cpl_die[c]];
            cpl_next[c].status = (cpl_status_i[c] inside {FlashProgramFail, FlashEraseFail,
                                                          FlashUncorrectable}) ?
                cpl_status_i[c] : FlashPass;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < Dies; d++) begin
        main_busy_q[d]   <= 1'b0;
        main_long_q[d]   <= 1'b0;
        main_id_q[d]     <= '0;
        main_state_q[d]  <= OpRunning;
        main_age_q[d]    <= '0;
        suspends_q[d]    <= '0;
        window_busy_q[d] <= 1'b0;
        window_id_q[d]   <= '0;
      end
      for (int c = 0; c < Channels; c++) begin
        unit_wait_q[c]   <= 1'b0;
        units_left_q[c]  <= '0;
        read_wait_q[c]   <= 1'b0;
        read_window_q[c] <= 1'b0;
        beat_die_q[c]    <= '0;
        fcpl_valid_q[c]  <= 1'b0;
        fcpl_q[c]        <= '0;
      end
    end else begin
      for (int d = 0; d < Dies; d++) begin
        if (main_age_q[d] != '1) begin
          main_age_q[d] <= main_age_q[d] + 1'b1;
        end
      end

      for (int c = 0; c < Channels; c++) begin
        // Completions
        if (fcpl_valid_q[c] && fcpl_ready[c]) begin
          fcpl_valid_q[c] <= 1'b0;
        end
        if (cpl_fire[c]) begin
          fcpl_valid_q[c] <= 1'b1;
          fcpl_q[c]       <= cpl_next[c];
          unique case (cpl_kind[c])
            2'd0: window_busy_q[cpl_die[c]] <= 1'b0;
            2'd1: begin
              main_state_q[cpl_die[c]] <= (main_state_q[cpl_die[c]] == OpSuspending) ?
                  OpSuspended : OpRunning;
              main_age_q[cpl_die[c]] <= '0;
            end
            default: begin
              main_busy_q[cpl_die[c]]  <= 1'b0;
              main_state_q[cpl_die[c]] <= OpRunning;
            end
          endcase
        end

        // Commands
        if (header[c]) begin
          beat_die_q[c] <= hdr[c].die;
          unit_wait_q[c] <= hdr[c].count != '0;
          units_left_q[c] <= hdr[c].count;
          read_wait_q[c] <= hdr[c].op == FlashRead;
          read_window_q[c] <= into_window[c];
          if (new_op[c]) begin
            if (into_window[c]) begin
              window_busy_q[hdr_die[c]] <= 1'b1;
              window_id_q[hdr_die[c]]   <= hdr[c].cmd_id;
            end else begin
              main_busy_q[hdr_die[c]]  <= 1'b1;
              main_long_q[hdr_die[c]]  <= hdr[c].op != FlashRead;
              main_id_q[hdr_die[c]]    <= hdr[c].cmd_id;
              main_state_q[hdr_die[c]] <= OpRunning;
              suspends_q[hdr_die[c]]   <= '0;
            end
          end
          if (suspend_issue[c]) begin
            suspends_q[hdr_die[c]] <= suspends_q[hdr_die[c]] + 1'b1;
            if (main_state_q[hdr_die[c]] == OpRunning) begin
              main_state_q[hdr_die[c]] <= OpSuspending;
              main_age_q[hdr_die[c]]   <= '0;
            end
          end
          if ((hdr[c].op == FlashResume) && main_busy_q[hdr_die[c]] &&
              (main_id_q[hdr_die[c]] == hdr[c].cmd_id) &&
              (main_state_q[hdr_die[c]] == OpSuspended) && !window_busy_q[hdr_die[c]]) begin
            main_state_q[hdr_die[c]] <= OpResuming;
            main_age_q[hdr_die[c]]   <= '0;
          end
        end else if (fcmd_valid[c]) begin
          units_left_q[c] <= units_left_q[c] - 1'b1;
          if (units_left_q[c] == count_t'(1)) begin
            unit_wait_q[c] <= 1'b0;
            read_wait_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      fch_idle[c] = !fcpl_valid_q[c] && !unit_wait_q[c];
      for (int k = 0; k < DiesPerChannel; k++) begin
        if (main_busy_q[k*Channels+c] || window_busy_q[k*Channels+c]) begin
          fch_idle[c] = 1'b0;
        end
      end
    end
  end

  // Host reads queued per die, from enqueue to their unit beat
  logic host_enq;
  die_t host_enq_die;
  logic host_issue   [Dies];

  assign host_enq     = req_valid[0] && req_ready[0];
  assign host_enq_die = req[0].die;

  always_comb begin
    for (int d = 0; d < Dies; d++) begin
      host_issue[d] = 1'b0;
    end
    for (int c = 0; c < Channels; c++) begin
      if (host_unit[c]) begin
        host_issue[die_t'({beat_die_q[c], ChannelWidth'(c)})] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int d = 0; d < Dies; d++) begin
        host_queued_q[d] <= '0;
      end
    end else begin
      for (int d = 0; d < Dies; d++) begin
        host_queued_q[d] <= host_queued_q[d] + 4'(host_enq && (host_enq_die == die_t'(d))) -
            4'(host_issue[d]);
      end
    end
  end

  // Watched host read: queued at a die whose program or erase has been
  // suspended fewer than 4 times, with no other host read queued or running
  // there
  logic                watched_q;
  logic                watched_done_q;
  die_t                watched_die_q;
  logic [        15:0] watched_handle_q;
  logic [AgeWidth-1:0] watched_age_q;

  assign watch_start_o = host_enq && watch_i && !watched_q && main_busy_q[host_enq_die] &&
      main_long_q[host_enq_die] && (suspends_q[host_enq_die] < CountBits'(SuspendLimit)) &&
      (host_queued_q[host_enq_die] == '0) && !window_busy_q[host_enq_die];

  always_comb begin
    watched_issued_o = 1'b0;
    for (int c = 0; c < Channels; c++) begin
      if (host_unit[c] && (fcmd[c].unit.handle == watched_handle_q) &&
          (die_t'({beat_die_q[c], ChannelWidth'(c)}) == watched_die_q)) begin
        watched_issued_o = watched_q && !watched_done_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q        <= 1'b0;
      watched_done_q   <= 1'b0;
      watched_die_q    <= '0;
      watched_handle_q <= '0;
      watched_age_q    <= '0;
    end else begin
      if (watch_start_o) begin
        watched_q        <= 1'b1;
        watched_die_q    <= host_enq_die;
        watched_handle_q <= req[0].handle;
        watched_age_q    <= '0;
      end else if (watched_q && !watched_done_q && (watched_age_q != '1)) begin
        watched_age_q <= watched_age_q + 1'b1;
      end
      if (watched_issued_o) begin
        watched_done_q <= 1'b1;
      end
    end
  end

  assign watched_o           = watched_q && !watched_done_q;
  assign suspend_issue_o     = |suspend_issue;
  assign conflict_o          = |conflict;
  assign window_other_read_o = |window_other;

  always_comb begin
    suspend_count_o = '0;
    for (int c = 0; c < Channels; c++) begin
      if (suspend_issue[c]) begin
        suspend_count_o = suspends_q[hdr_die[c]];
      end
    end
  end

  // Invariants that make the suspend limit inductive. They compare the
  // harness's view of each die with the die's own state inside the RTL, and
  // they are the only checks that look inside it.
  logic [Dies-1:0] count_over;
  logic [Dies-1:0] want_over;
  logic [Dies-1:0] busy_idle;
  logic [Dies-1:0] counted_over;
  logic [Dies-1:0] pending_over;
  logic [Dies-1:0] pop_idle;
  logic [Dies-1:0] pop_busy;
  logic [Dies-1:0] window_lost;
  logic [Dies-1:0] state_invalid;

  for (genvar c = 0; c < Channels; c++) begin : g_inv_chan
    for (genvar k = 0; k < DiesPerChannel; k++) begin : g_inv_die
      localparam int unsigned D = k * Channels + c;
      die_state_e     rtl_state;
      suspend_count_t rtl_count;
      want_e          rtl_want;
      logic           rtl_cmd_valid;
      flash_header_t  rtl_cmd;
      logic           rtl_pop_valid;
      logic           rtl_pop_die;
      logic           rtl_pop;
      logic           rtl_read_busy;
      cmd_id_t        rtl_read_id;

      assign rtl_state = u_dut.g_chan[c].u_chan.g_die[k].u_die.state_q;
      assign rtl_count = u_dut.g_chan[c].u_chan.g_die[k].u_die.suspend_count_q;
      assign rtl_want  = u_dut.g_chan[c].u_chan.g_die[k].u_die.want_q.kind;
      assign rtl_read_busy = u_dut.g_chan[c].u_chan.g_die[k].u_die.read_busy_q;
      assign rtl_read_id = u_dut.g_chan[c].u_chan.g_die[k].u_die.read_q.id;
      assign rtl_cmd_valid = u_dut.g_chan[c].u_chan.cmd_valid_q;
      assign rtl_cmd = u_dut.g_chan[c].u_chan.cmd_hdr_q;
      assign rtl_pop_valid = u_dut.g_chan[c].u_chan.req_valid_q ||
          u_dut.g_chan[c].u_chan.rd_wait_q;
      assign rtl_pop_die = u_dut.g_chan[c].u_chan.req_die_q == die_in_channel_t'(k);

      // The die never counts past the limit, and asks for a suspend only
      // below it
      assign count_over[D] = rtl_count > SuspendCountWidth'(SuspendLimit);
      assign want_over[D] = (rtl_want == WantSuspend) &&
          (rtl_count >= SuspendCountWidth'(SuspendLimit));

      // A command popped for a die, from its descriptor read to its header,
      // finds the die busy, and the sequencer idle there unless the command
      // is a read in a suspend window. An operation or window read the
      // sequencer runs finds the die busy with it too.
      // The suspends sent for that operation were all counted by the die,
      // and a suspend waiting in the command register is counted but not yet
      // sent. A command can wait there for as long as a program's beats take,
      // which is longer than the induction depth.
      assign state_invalid[D] = rtl_state > DieResuming;
      assign busy_idle[D] = main_busy_q[D] && (rtl_state == DieIdle);
      assign rtl_pop = (rtl_pop_valid && rtl_pop_die) ||
          (rtl_cmd_valid && (rtl_cmd.op inside {FlashRead, FlashProgram, FlashErase}) &&
           (rtl_cmd.die == die_in_channel_t'(k)));
      assign pop_idle[D] = rtl_pop && (rtl_state == DieIdle);
      assign pop_busy[D] = rtl_pop && (((rtl_state == DieRun) && main_busy_q[D]) || window_busy_q[D] ||
          !((rtl_state == DieRun) || ((rtl_state == DieSuspended) && rtl_read_busy)));
      assign window_lost[D] = window_busy_q[D] && !(rtl_read_busy && (rtl_read_id == window_id_q[D]));
      assign counted_over[D] = main_busy_q[D] && (32'(suspends_q[D]) > 32'(rtl_count));
      assign pending_over[D] = rtl_cmd_valid && (rtl_cmd.op == FlashSuspend) &&
          (rtl_cmd.die == die_in_channel_t'(k)) &&
          (((rtl_state != DieIdle) && (rtl_count == '0)) ||
           (main_busy_q[D] && (main_id_q[D] == rtl_cmd.cmd_id) &&
            (32'(suspends_q[D]) >= 32'(rtl_count))));
    end
  end

  assign invariant_broken_o = |{state_invalid, count_over, want_over, busy_idle, pop_idle,
                                pop_busy, window_lost, counted_over, pending_over};

`ifdef FORMAL
  logic formal_first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    formal_first_q <= 1'b0;
  end

  always_comb begin
    if (formal_first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // At most 4 suspends of one operation, and the invariants meant to make
  // it inductive
  die_suspend_limit :
  assert property (@(posedge clk_i) !rst_ni || !(|suspend_over));
  die_state_valid :
  assert property (@(posedge clk_i) !rst_ni || !(|state_invalid));
  die_count_bound :
  assert property (@(posedge clk_i) !rst_ni || !(|{count_over, want_over}));
  die_busy_idle :
  assert property (@(posedge clk_i) !rst_ni || !(|busy_idle));
  die_pop_idle :
  assert property (@(posedge clk_i) !rst_ni || !(|pop_idle));
  die_pop_busy :
  assert property (@(posedge clk_i) !rst_ni || !(|pop_busy));
  die_window_lost :
  assert property (@(posedge clk_i) !rst_ni || !(|window_lost));
  die_suspends_counted :
  assert property (@(posedge clk_i) !rst_ni || !(|{counted_over, pending_over}));

  // A queued host read is issued within ReadBound cycles
  die_read_bound :
  assert property (@(posedge clk_i) !rst_ni || !watched_o ||
                   (watched_age_q < AgeWidth'(ReadBound)));

  // One operation per die, except host reads in a suspend window
  die_one_operation :
  assert property (@(posedge clk_i) !rst_ni || !conflict_o);
  die_window_host_only :
  assert property (@(posedge clk_i) !rst_ni || !window_other_read_o);

  die_cover_suspend :
  cover property (@(posedge clk_i) rst_ni && suspend_issue_o);
  die_cover_watched_read :
  cover property (@(posedge clk_i) rst_ni && watched_issued_o);
`endif

endmodule
