// Operation state of one die. The die runs one read, program or erase at a
// time, and while a program or erase is suspended it runs host reads one at a
// time. Each cycle it registers what it wants from its channel next: a pop
// from one of its queues in class order, a suspend or a resume. A window
// ends after the hold time without a host read, or once the operation's
// windows have been idle for four last hold times in all, so reads that keep
// arriving within the hold cannot leave the operation waiting for ever.

`include "aqf_assert.svh"

module aqf_diesched_die
  import aqf_pkg::*;
  import aqf_diesched_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  hold_t       hold_i,
    input  hold_t       hold_last_i,
    input  logic        halt_i,
    input  class_mask_t nonempty_i,
    input  cmd_id_t     head_i        [Classes],
    input  logic        erase_urgent_i,
    output want_t       want_o,
    input  logic        grant_i,
    input  logic        fill_valid_i,
    input  port_index_t fill_port_i,
    input  die_ctx_t    fill_ctx_i,
    input  superblock_t fill_block_i,
    input  page_t       fill_page_i,
    input  die_event_e  event_i,
    output die_status_t status_o
);

  die_state_e     state_q;
  slot_t          op_q;
  logic           read_busy_q;
  slot_t          read_q;
  suspend_count_t suspend_count_q;
  hold_t          hold_count_q;
  idle_t          op_idle_q;
  idle_t          idle_limit;
  logic           window_idle;
  want_t          want_q;
  want_t          want_next;
  op_class_e      pick;
  logic           op_long;
  logic           hold_done;
  logic           host_read_queued;

  assign host_read_queued = nonempty_i[ClassHostRead];
  assign op_long = op_q.cls inside {ClassHostProg, ClassGcProg, ClassErase};
  assign window_idle = (state_q == DieSuspended) && !host_read_queued && !read_busy_q;
  assign idle_limit = idle_t'(hold_last_i) * idle_t'(SuspendLimit);
  assign hold_done = (hold_count_q >= ((suspend_count_q == SuspendCountWidth'(SuspendLimit)) ?
                                       hold_last_i : hold_i)) || (op_idle_q >= idle_limit);

  // Class order, with an urgent erase ahead of programs
  always_comb begin
    if (nonempty_i[ClassHostRead]) begin
      pick = ClassHostRead;
    end else if (nonempty_i[ClassGcRead]) begin
      pick = ClassGcRead;
    end else if (erase_urgent_i && nonempty_i[ClassErase]) begin
      pick = ClassErase;
    end else if (nonempty_i[ClassHostProg]) begin
      pick = ClassHostProg;
    end else if (nonempty_i[ClassGcProg]) begin
      pick = ClassGcProg;
    end else begin
      pick = ClassErase;
    end
  end

  // Next request to the channel
  always_comb begin
    want_next = '{kind: WantNone, cls: pick, id: head_i[pick]};
    unique case (state_q)
      DieIdle: begin
        if (nonempty_i != '0) begin
          want_next.kind = WantPop;
        end
      end
      DieRun: begin
        if (op_long && host_read_queued &&
            (suspend_count_q < SuspendCountWidth'(SuspendLimit))) begin
          want_next.kind = WantSuspend;
          want_next.id   = op_q.id;
        end
      end
      DieSuspended: begin
        if (!read_busy_q) begin
          if (host_read_queued) begin
            want_next = '{kind: WantPop, cls: ClassHostRead, id: head_i[ClassHostRead]};
          end else if (hold_done) begin
            want_next.kind = WantResume;
            want_next.id   = op_q.id;
          end
        end
      end
      default: ;
    endcase
  end

  // A grant or completion changes the state, so the request of the cycle
  // after it, computed from the old state, is dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      want_q <= '{kind: WantNone, cls: ClassHostRead, id: '0};
    end else if (grant_i || (event_i != EventNone) || halt_i) begin
      want_q <= '{kind: WantNone, cls: ClassHostRead, id: '0};
    end else begin
      want_q <= want_next;
    end
  end

  // Operation state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= DieIdle;
      op_q            <= '{id: '0, port: '0, cls: ClassHostRead, ctx: '0, block: '0, page: '0};
      read_busy_q     <= 1'b0;
      read_q          <= '{id: '0, port: '0, cls: ClassHostRead, ctx: '0, block: '0, page: '0};
      suspend_count_q <= '0;
      hold_count_q    <= '0;
      op_idle_q       <= '0;
    end else begin
      if (grant_i) begin
        unique case (want_q.kind)
          WantPop: begin
            if (state_q == DieIdle) begin
              state_q         <= DieRun;
              op_q.id         <= want_q.id;
              op_q.cls        <= want_q.cls;
              suspend_count_q <= '0;
            end else begin
              read_busy_q <= 1'b1;
              read_q.id   <= want_q.id;
              read_q.cls  <= ClassHostRead;
            end
          end
          WantSuspend: begin
            state_q         <= DieSuspending;
            suspend_count_q <= suspend_count_q + 1'b1;
          end
          WantResume: begin
            state_q <= DieResuming;
          end
          default: ;
        endcase
      end

      if (fill_valid_i) begin
        if (read_busy_q) begin
          read_q.port  <= fill_port_i;
          read_q.ctx   <= fill_ctx_i;
          read_q.block <= fill_block_i;
          read_q.page  <= fill_page_i;
        end else begin
          op_q.port  <= fill_port_i;
          op_q.ctx   <= fill_ctx_i;
          op_q.block <= fill_block_i;
          op_q.page  <= fill_page_i;
        end
      end

      unique case (event_i)
        EventSuspended: state_q <= DieSuspended;
        EventResumed:   state_q <= DieRun;
        EventOpDone:    state_q <= DieIdle;
        EventReadDone:  read_busy_q <= 1'b0;
        default: ;
      endcase

      // Hold time counts while no host read is queued or running
      if (!window_idle) begin
        hold_count_q <= '0;
      end else if (hold_count_q != '1) begin
        hold_count_q <= hold_count_q + 1'b1;
      end

      // Idle time of every window of the operation
      if (grant_i && (want_q.kind == WantPop) && (state_q == DieIdle)) begin
        op_idle_q <= '0;
      end else if (window_idle && (op_idle_q != '1)) begin
        op_idle_q <= op_idle_q + 1'b1;
      end
    end
  end

  assign want_o = want_q;
  assign status_o = '{
          state: state_q,
          op: op_q,
          read_busy: read_busy_q,
          read: read_q,
          suspends_spent: suspend_count_q == SuspendCountWidth'(SuspendLimit)
      };

  `AQF_ASSERT(die_suspend_bound, suspend_count_q <= SuspendCountWidth'(SuspendLimit), clk_i, rst_ni)
  `AQF_ASSERT(die_grant_wanted, !grant_i || (want_q.kind != WantNone), clk_i, rst_ni)
  `AQF_ASSERT(die_no_grant_on_event, !(grant_i && (event_i != EventNone)), clk_i, rst_ni)
  `AQF_ASSERT(die_suspend_only_long,
              !(grant_i && (want_q.kind == WantSuspend)) || ((state_q == DieRun) && op_long),
              clk_i, rst_ni)
  `AQF_ASSERT(
      die_window_host_reads,
      !(grant_i && (want_q.kind == WantPop) && (state_q != DieIdle)) || ((state_q == DieSuspended) && (want_q.cls == ClassHostRead)),
      clk_i, rst_ni)
  `AQF_ASSERT(die_suspended_event, (event_i != EventSuspended) || (state_q == DieSuspending),
              clk_i, rst_ni)
  `AQF_ASSERT(die_resumed_event, (event_i != EventResumed) || (state_q == DieResuming), clk_i,
              rst_ni)
  `AQF_ASSERT(die_read_only_in_window, !read_busy_q || (state_q == DieSuspended), clk_i, rst_ni)
  // Once the operation's windows have idled for the limit, a window with no
  // host read asks to resume in the next cycle, unless a grant, completion
  // or halt drops the request
  `AQF_ASSERT(
      die_window_idle_bound,
      (window_idle && (op_idle_q >= idle_limit) && !grant_i && (event_i == EventNone) && !halt_i) |=> (want_q.kind == WantResume),
      clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(die_want_known, want_q.kind, clk_i, rst_ni)

endmodule
