// Unit testbench of the die scheduler with a behavioral sequencer and die model

`timescale 1ns / 1ps

module tb_diesched;
  import aqf_pkg::*;

  localparam int unsigned Ports = 5;
  localparam int unsigned IdentWidth = SuperblockWidth + PageWidth + UnitWidth;
  localparam int unsigned Idents = 1 << IdentWidth;
  localparam longint unsigned Watchdog = 400000;

  // Die model states
  localparam int DsIdle = 0;
  localparam int DsBusy = 1;
  localparam int DsSuspending = 2;
  localparam int DsSuspended = 3;
  localparam int DsResuming = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1.5 clk = ~clk;

  cfg_t                             cfg;
  superblock_count_t                free_count;
  logic                             init_done;
  logic                             drained;
  logic              [   Ports-1:0] req_valid;
  logic              [   Ports-1:0] req_ready;
  die_req_t                         req         [   Ports];
  logic              [   Ports-1:0] cpl_valid;
  logic              [   Ports-1:0] cpl_ready;
  die_cpl_t                         cpl         [   Ports];
  logic              [Channels-1:0] pend_rd_en;
  pending_addr_t                    pend_rd_addr[Channels];
  pending_unit_t                    pend_rd_data[Channels];
  pending_unit_t                    pend_rd_next[Channels];
  logic              [Channels-1:0] fcmd_valid;
  logic              [Channels-1:0] fcmd_ready;
  flash_beat_t                      fcmd        [Channels];
  logic              [Channels-1:0] fcpl_valid;
  logic              [Channels-1:0] fcpl_ready;
  flash_cpl_t                       fcpl        [Channels];
  logic              [Channels-1:0] fch_idle;
  logic                             flash_halt;

  aqf_diesched #(
      .Ports(Ports)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .free_count_i  (free_count),
      .init_done_o   (init_done),
      .drained_o     (drained),
      .req_valid_i   (req_valid),
      .req_ready_o   (req_ready),
      .req_i         (req),
      .cpl_valid_o   (cpl_valid),
      .cpl_ready_i   (cpl_ready),
      .cpl_o         (cpl),
      .pend_rd_en_o  (pend_rd_en),
      .pend_rd_addr_o(pend_rd_addr),
      .pend_rd_data_i(pend_rd_data),
      .fcmd_valid_o  (fcmd_valid),
      .fcmd_ready_i  (fcmd_ready),
      .fcmd_o        (fcmd),
      .fcpl_valid_i  (fcpl_valid),
      .fcpl_ready_o  (fcpl_ready),
      .fcpl_i        (fcpl),
      .fch_idle_i    (fch_idle),
      .flash_halt_o  (flash_halt)
  );

  // Cycles from a read's completion at the die model to the next read's
  // header at the same die, through the completion and issue pipelines
  localparam int IssueSlack = 16;

  // Test controls
  string  test_name;
  int     seed;
  longint cycle;
  int     errors;
  int     ready_pct;
  int     cpl_ready_pct;
  int     fcpl_pct;
  int     valid_pct;
  int     t_read;
  int     t_prog;
  int     t_erase;
  int     t_suspend;
  int     t_resume;
  int     t_xfer;
  int     fail_pct;

  function automatic void error(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  // Requests
  typedef struct {
    int       port;
    die_req_t req;
    longint   hs;
    bit       accepted;
    bit       issued;
    bit       done;
    bit       killed;
    bit       want_valid;
    int       suspends;
    die_cpl_t expected;
    int       ident;
    longint   issue_at;
    longint   done_at;
  } rec_t;

  rec_t          recs               [int];
  int            next_serial;
  int            ident_owner        [int];
  int            next_ident;
  int            send_q             [   Ports] [      $];
  int            queued             [    Dies] [Classes] [$];
  int            outstanding;
  int            accepted_total;
  int            completed_total;

  // Die model
  int            ds_state           [    Dies];
  int            ds_serial          [    Dies];
  int            ds_cmd             [    Dies];
  int            ds_class           [    Dies];
  int            ds_left            [    Dies];
  int            ds_timer           [    Dies];
  int            ds_suspends        [    Dies];
  bit            ds_win             [    Dies];
  int            ds_win_serial      [    Dies];
  int            ds_win_cmd         [    Dies];
  int            ds_win_left        [    Dies];
  int            ds_last_cmd        [    Dies];
  longint        ds_free_at         [    Dies];
  longint        ds_busy_end        [    Dies];
  // Idle time of the running operation's windows before the last busy end,
  // counted up to each window read's header and to each resume, and the
  // operation's window reads
  longint        ds_op_idle         [    Dies];
  int            ds_op_reads        [    Dies];
  longint        ds_prev_susp_end   [    Dies];
  int            issue_log          [    Dies] [      $];

  // Channel bus, used when t_xfer is set: a program's data-in and a read's
  // data-out take t_xfer cycles per unit and hold the bus, first come first
  // served. Window reads do not use it.
  int            ds_in              [    Dies];
  int            ds_out             [    Dies];
  int            bus_die            [Channels];
  longint        last_read_issue    [    Dies];
  longint        read_wait_max;
  int            read_wait_count;

  // Channel model
  flash_cpl_t    cplq               [Channels] [      $];
  bit            hdr_open           [Channels];
  flash_header_t cur_hdr            [Channels];
  flash_unit_t   cur_units          [Channels] [      $];
  bit            presenting         [   Ports];
  bit            cpl_presenting     [Channels];

  // Coverage and measurements
  int            cov_suspends;
  int            cov_windows_full;
  longint        cov_window_idle_max;
  int            cov_read_met_cap;
  int            cov_erase_aged;
  int            cov_erase_free_low;
  int            cov_pool_full;
  int            cov_reset_discards;
  int            cov_resets;
  int            cov_stale_suspend;
  int            cov_streamed_beats;
  int            beat_gaps;
  longint        lat_first_header;
  longint        lat_visible;
  int            read_met_cap_serial[       $];

  // Every-die test: channel program hold and append patterns
  longint        last_hdr_at        [Channels];
  longint        cap_last           [    Dies];
  int            issued_per         [    Dies] [Classes];
  int            issues_total;
  int            last_hs_die;
  int            last_hs_cls;
  longint        last_hs_at;
  int            cov_same_back;
  int            cov_chan_spread;
  int            cov_append_pop;
  int            hold_checks;
  int            hold_reads_seen;
  int            hold_binding;
  longint        append_at          [    Dies] [Classes];

  // Free count history
  longint        free_low_since;
  longint        last_free_low;

  // Host-read reserve, one descriptor per die and at most a quarter of the
  // pool. The other classes may hold Descriptors - ReserveExpected -
  // MapShareExpected, or Descriptors - ReserveExpected when taken on the map
  // port. The block frees a descriptor as its completion enters the port's
  // output FIFO, and we count it free when the completion is offered at the
  // port, so our free count is never below the block's as the block sees it
  // and our count of what the other classes hold never above it. The block
  // hands the descriptor out again some cycles later, which the
  // specification does not time, and ReleaseSlack covers that.
  localparam int unsigned ReserveExpected = (Dies < Descriptors / 4) ? Dies : Descriptors / 4;
  localparam int unsigned MapShareExpected = VariantC ? ReserveExpected : 0;
  localparam int MapPortIndex = 4;
  localparam int ReleaseSlack = 32;

  // Enqueue handshake to the header of a host read at an idle die
  localparam int EnqueueToHeader = 9;

  bit     reserve_checks;
  bit     fcmd_hold        [Channels];
  int     stall_cycles     [   Ports];
  longint offer_at         [int];
  int     free_at_hs       [int];
  longint offered_cpl_at   [int];
  int     other_held;
  int     in_use;
  longint suspend_at       [    Dies];
  bit     reserve_finished;

  function automatic pending_unit_t pend_value(pending_addr_t addr, int channel);
    pending_unit_t value;
    value.handle = handle_t'(addr * 37 + channel * 11 + 5);
    value.lpn    = host_lpn_t'(addr * 32'h9E37 + channel);
    value.seq    = seq_t'({addr, 8'(channel), 16'hBEEF});
    return value;
  endfunction

  function automatic int ident_of(superblock_t block, page_t page, unit_t unit);
    return int'({block, page, unit});
  endfunction

  function automatic op_class_e class_of(int c);
    return op_class_e'(c);
  endfunction

  function automatic bit is_long(int c);
    return (c == ClassHostProg) || (c == ClassGcProg) || (c == ClassErase);
  endfunction

  // New request into a port's send queue
  function automatic int make_request(int port, op_class_e cls, int die, int count);
    rec_t r;
    int   serial;
    int   ident;
    serial = next_serial++;
    do begin
      ident      = next_ident;
      next_ident = (next_ident + 1) % Idents;
    end while (ident_owner.exists(
        ident
    ));
    ident_owner[ident] = serial;
    r = '{
        port: port,
        req: '0,
        hs: 0,
        accepted: 0,
        issued: 0,
        done: 0,
        killed: 0,
        want_valid: 0,
        suspends: 0,
        expected: '0,
        ident: ident,
        issue_at: 0,
        done_at: 0
    };
    r.req.cls = cls;
    r.req.die = die_t'(die);
    {r.req.block, r.req.page, r.req.unit} = IdentWidth'(ident);
    r.req.planes = plane_mask_t'($urandom_range(1, (1 << Planes) - 1));
    r.req.ctx = die_ctx_t'(serial);
    if (cls == ClassHostProg || cls == ClassGcProg) begin
      r.req.count   = count_t'(count);
      r.req.to_host = 1'b0;
      r.req.handle  = handle_t'($urandom_range(0, 15));
    end else if (cls == ClassErase) begin
      r.req.count  = '0;
      r.req.handle = '0;
    end else begin
      r.req.count   = count_t'(1);
      r.req.to_host = (cls == ClassHostRead) && (port == 0);
      r.req.handle  = handle_t'($urandom);
    end
    recs[serial] = r;
    send_q[port].push_back(serial);
    return serial;
  endfunction

  function automatic int random_count();
    return $urandom_range(1, UnitsPerProgram);
  endfunction

  // Drop every request the block held, at reset
  function automatic void kill_outstanding();
    foreach (recs[s]) begin
      if (recs[s].accepted && !recs[s].done && !recs[s].killed) begin
        recs[s].killed = 1'b1;
        if (ident_owner.exists(recs[s].ident) && ident_owner[recs[s].ident] == s) begin
          ident_owner.delete(recs[s].ident);
        end
        outstanding--;
      end
    end
    for (int d = 0; d < Dies; d++) begin
      for (int c = 0; c < Classes; c++) begin
        queued[d][c].delete();
      end
    end
  endfunction

  // Class order check at an issue from an idle die
  task automatic check_priority(int die, int cls, int serial, longint now);
    longint freed;
    bit     erase_urgent_sure;
    bit     erase_calm_sure;
    freed = ds_free_at[die];
    if (queued[die][cls].size() == 0 || queued[die][cls][0] != serial) begin
      error($sformatf("die %0d class %0d issued serial %0d out of queue order", die, cls, serial));
    end
    for (int h = 0; h < Classes; h++) begin
      foreach (queued[die][h][i]) begin
        int     other;
        longint waited_since;
        other = queued[die][h][i];
        waited_since = recs[other].hs;
        if (waited_since + 2 > freed || other == serial) continue;
        if (h == ClassErase && (cls == ClassHostProg || cls == ClassGcProg)) begin
          erase_urgent_sure = ((freed - waited_since) > longint'(cfg.erase_age_limit) + 2) ||
              (free_low_since >= 0 && free_low_since + 3 <= freed);
          if (erase_urgent_sure) begin
            error($sformatf("die %0d issued class %0d while erase %0d was urgent", die, cls, other
                  ));
          end
        end else if (cls == ClassErase && (h == ClassHostProg || h == ClassGcProg)) begin
          erase_calm_sure = ((now - recs[serial].hs) + 2 < longint'(cfg.erase_age_limit)) &&
              (last_free_low + 3 < freed);
          if (erase_calm_sure) begin
            error($sformatf("die %0d issued an erase that was not urgent ahead of class %0d", die, h
                  ));
          end
        end else if (h < cls && !(cls == ClassErase && h >= ClassHostProg)) begin
          error($sformatf(
                "die %0d issued class %0d while class %0d serial %0d waited since %0d (free at %0d)",
                die,
                cls,
                h,
                other,
                waited_since,
                freed
                ));
        end
      end
    end
    if (cls == ClassErase) begin
      if ((now - recs[serial].hs) > longint'(cfg.erase_age_limit)) cov_erase_aged++;
      if (last_free_low + 3 >= freed) cov_erase_free_low++;
    end
  endtask

  // Programs are held back on a channel while one of its dies has a host
  // read queued, except behind an operation suspended four times. The pick
  // of this program came after the previous header of the channel, so only
  // reads queued HoldSlack cycles before that header are taken as seen.
  localparam int HoldSlack = 8;

  task automatic check_channel_hold(int channel, longint prev_header);
    hold_checks++;
    for (int k = 0; k < DiesPerChannel; k++) begin
      int die;
      die = k * Channels + channel;
      if (cap_last[die] + HoldSlack >= prev_header) continue;
      foreach (queued[die][ClassHostRead][i]) begin
        int serial;
        serial = queued[die][ClassHostRead][i];
        hold_reads_seen++;
        if (recs[serial].hs + HoldSlack <= prev_header) begin
          error($sformatf(
                "program header on channel %0d while host read %0d waited at die %0d since %0d (previous header %0d)",
                channel,
                serial,
                die,
                recs[serial].hs,
                prev_header
                ));
        end
      end
    end
  endtask

  // A complete command reached the die model
  task automatic dispatch(int channel, flash_header_t hdr, flash_unit_t beats[$], longint now);
    int   die;
    int   serial;
    rec_t r;
    die = int'(hdr.die) * Channels + channel;
    if (hdr.op == FlashSuspend) begin
      bit hr_waiting;
      hr_waiting = 1'b0;
      foreach (queued[die][ClassHostRead][i]) begin
        if (recs[queued[die][ClassHostRead][i]].hs < now) hr_waiting = 1'b1;
      end
      if (!hr_waiting) error($sformatf("suspend at die %0d with no host read queued", die));
      if (ds_state[die] == DsIdle && int'(hdr.cmd_id) == ds_last_cmd[die]) begin
        cov_stale_suspend++;
        return;
      end
      if (ds_state[die] != DsBusy || int'(hdr.cmd_id) != ds_cmd[die]) begin
        error($sformatf(
              "suspend at die %0d id %0d in state %0d running id %0d",
              die,
              hdr.cmd_id,
              ds_state[die],
              ds_cmd[die]
              ));
        return;
      end
      if (!is_long(ds_class[die])) error($sformatf("suspend of a read at die %0d", die));
      ds_suspends[die]++;
      if (recs.exists(ds_serial[die])) recs[ds_serial[die]].suspends++;
      cov_suspends++;
      suspend_at[die] = now;
      if (ds_suspends[die] > 4)
        error($sformatf("die %0d suspended %0d times", die, ds_suspends[die]));
      ds_state[die] = DsSuspending;
      ds_timer[die] = t_suspend;
      return;
    end
    if (hdr.op == FlashResume) begin
      longint hold;
      longint idle_total;
      if (ds_state[die] != DsSuspended || int'(hdr.cmd_id) != ds_cmd[die] || ds_win[die]) begin
        error($sformatf(
              "resume at die %0d id %0d in state %0d window %0d",
              die,
              hdr.cmd_id,
              ds_state[die],
              ds_win[die]
              ));
        return;
      end
      hold = (ds_suspends[die] == 4) ? longint'(cfg.suspend_hold_last) : longint'(cfg.suspend_hold);
      // The window's idle time counted here runs to each read's header, so
      // it is a few cycles a read above the scheduler's own
      idle_total = ds_op_idle[die] + now - ds_busy_end[die];
      ds_op_idle[die] = idle_total;
      if (now < ds_busy_end[die] + hold && idle_total < 4 * longint'(cfg.suspend_hold_last)) begin
        error($sformatf(
              "resume at die %0d after %0d idle cycles, hold %0d, %0d idle in the operation's windows",
              die, now - ds_busy_end[die], hold, idle_total));
      end
      if (idle_total > 4 * longint'(cfg.suspend_hold_last) +
                       16 * longint'(ds_op_reads[die] + ds_suspends[die])) begin
        error($sformatf("windows at die %0d idle for %0d cycles with %0d reads, last hold %0d",
                        die, idle_total, ds_op_reads[die], cfg.suspend_hold_last));
      end
      if (idle_total > cov_window_idle_max) cov_window_idle_max = idle_total;
      foreach (queued[die][ClassHostRead][i]) begin
        if (recs[queued[die][ClassHostRead][i]].hs + 2 <= ds_busy_end[die]) begin
          error($sformatf(
                "resume at die %0d left host read %0d behind", die, queued[die][ClassHostRead][i]));
        end
      end
      if (ds_suspends[die] == 4) cov_windows_full++;
      ds_state[die] = DsResuming;
      ds_timer[die] = t_resume;
      return;
    end

    // Read, program or erase
    if (!ident_owner.exists(ident_of(hdr.block, hdr.page, hdr.unit))) begin
      error($sformatf("command on channel %0d names no request", channel));
      return;
    end
    serial = ident_owner[ident_of(hdr.block, hdr.page, hdr.unit)];
    r = recs[serial];
    if (!r.accepted || r.issued || r.killed) begin
      error($sformatf("serial %0d issued twice or before its enqueue", serial));
      return;
    end
    if (int'(r.req.die) != die) error($sformatf("serial %0d went to die %0d", serial, die));
    if (hdr.planes != r.req.planes) error($sformatf("serial %0d planes", serial));
    unique case (r.req.cls)
      ClassHostRead, ClassGcRead: begin
        if (hdr.op != FlashRead || hdr.count != 1 || beats.size() != 1) begin
          error($sformatf("serial %0d read header", serial));
        end else if (beats[0].to_host != r.req.to_host || beats[0].handle != r.req.handle ||
                     beats[0].lpn != 0 || beats[0].seq != 0) begin
          error($sformatf("serial %0d read unit beat", serial));
        end
      end
      ClassHostProg, ClassGcProg: begin
        if (hdr.op != FlashProgram || hdr.count != r.req.count) begin
          error($sformatf("serial %0d program header", serial));
        end
        foreach (beats[i]) begin
          pending_addr_t addr;
          pending_ref_t  pref;
          pending_unit_t value;
          pref  = pending_ref_t'(r.req.handle[$bits(pending_ref_t)-1:0]);
          addr  = '{stream: pref.stream, die: hdr.die, slot: pref.slot, unit: program_unit_t'(i)};
          value = pend_value(addr, channel);
          if (beats[i].to_host || beats[i].handle != value.handle || beats[i].lpn != value.lpn ||
              beats[i].seq != value.seq) begin
            error($sformatf("serial %0d program unit %0d", serial, i));
          end
        end
      end
      default: begin
        if (hdr.op != FlashErase || hdr.count != 0)
          error($sformatf("serial %0d erase header", serial));
      end
    endcase

    // One operation at a time, host reads only in a window
    if (ds_state[die] == DsSuspended && !ds_win[die]) begin
      if (r.req.cls != ClassHostRead) begin
        error($sformatf("class %0d issued in a suspend window at die %0d", r.req.cls, die));
      end
      if (queued[die][ClassHostRead].size() == 0 || queued[die][ClassHostRead][0] != serial) begin
        error($sformatf("window read %0d out of order at die %0d", serial, die));
      end
      ds_win[die] = 1'b1;
      ds_op_idle[die] += now - ds_busy_end[die];
      ds_op_reads[die]++;
      ds_win_serial[die] = serial;
      ds_win_cmd[die] = int'(hdr.cmd_id);
      ds_win_left[die] = t_read;
    end else if (ds_state[die] == DsIdle) begin
      check_priority(die, int'(r.req.cls), serial, now);
      ds_op_idle[die] = 0;
      ds_op_reads[die] = 0;
      ds_state[die] = DsBusy;
      ds_serial[die] = serial;
      ds_cmd[die] = int'(hdr.cmd_id);
      ds_class[die] = int'(r.req.cls);
      ds_suspends[die] = 0;
      ds_left[die] = (r.req.cls inside {ClassHostRead, ClassGcRead}) ? t_read :
          (r.req.cls == ClassErase) ? t_erase : t_prog;
      ds_in[die] = (r.req.cls inside {ClassHostProg, ClassGcProg}) ? t_xfer * int'(hdr.count) : 0;
      ds_out[die] = (r.req.cls inside {ClassHostRead, ClassGcRead}) ? t_xfer : 0;
    end else begin
      error($sformatf(
            "serial %0d class %0d issued to busy die %0d state %0d",
            serial,
            r.req.cls,
            die,
            ds_state[die]
            ));
      return;
    end
    foreach (queued[die][r.req.cls][i]) begin
      if (queued[die][r.req.cls][i] == serial) begin
        queued[die][r.req.cls].delete(i);
        break;
      end
    end
    if (r.req.cls == ClassHostRead) begin
      for (int k = 0; k < DiesPerChannel; k++) begin
        int other;
        other = k * Channels + channel;
        if (other == die || ds_state[other] != DsIdle) continue;
        for (int c = ClassHostProg; c <= ClassGcProg; c++) begin
          if (queued[other][c].size() > 0 && recs[queued[other][c][0]].hs + HoldSlack < now &&
              ds_free_at[other] + HoldSlack < now)
            hold_binding++;
        end
      end
    end
    if (r.req.cls == ClassHostRead) begin
      longint oldest;
      oldest = (last_read_issue[die] > r.hs) ? last_read_issue[die] : r.hs;
      if (now - oldest > read_wait_max) read_wait_max = now - oldest;
      read_wait_count++;
      last_read_issue[die] = now;
    end
    issued_per[die][int'(r.req.cls)]++;
    issues_total++;
    recs[serial].issued   = 1'b1;
    recs[serial].issue_at = now;
    issue_log[die].push_back(serial);
    if (lat_first_header < 0) lat_first_header = now - r.hs;
  endtask

  // Finish an operation in the model
  task automatic finish(int channel, int die, int serial, int cmd_id);
    flash_cpl_t c;
    rec_t       r;
    c = '0;
    c.die    = die_in_channel_t'(die / Channels);
    c.cmd_id = cmd_id_t'(cmd_id);
    c.status = FlashPass;
    if (recs.exists(serial)) begin
      r = recs[serial];
      if ($urandom_range(0, 99) < fail_pct) begin
        unique case (r.req.cls)
          ClassHostRead, ClassGcRead: c.status = FlashUncorrectable;
          ClassHostProg, ClassGcProg: begin
            c.status      = FlashProgramFail;
            c.fail_planes = plane_mask_t'($urandom_range(1, (1 << Planes) - 1));
          end
          default: begin
            c.status      = FlashEraseFail;
            c.fail_planes = plane_mask_t'($urandom_range(1, (1 << Planes) - 1));
          end
        endcase
      end
      if (r.req.cls inside {ClassHostRead, ClassGcRead}) begin
        c.lpn = host_lpn_t'($urandom);
        c.seq = seq_t'({$urandom, $urandom});
      end
      recs[serial].done_at = cycle;
      if (!r.killed) begin
        recs[serial].want_valid = 1'b1;
        recs[serial].expected = '{
            cls: r.req.cls,
            die: r.req.die,
            ctx: r.req.ctx,
            status: c.status,
            fail_planes: c.fail_planes,
            lpn: c.lpn,
            seq: c.seq,
            block: r.req.block,
            page: r.req.page
        };
      end
    end
    cplq[channel].push_back(c);
  endtask

  task automatic ack(int channel, int die, int cmd_id, flash_status_e status);
    flash_cpl_t c;
    c = '0;
    c.die = die_in_channel_t'(die / Channels);
    c.cmd_id = cmd_id_t'(cmd_id);
    c.status = status;
    cplq[channel].push_back(c);
  endtask

  // Die timers
  task automatic advance_dies();
    for (int d = 0; d < Dies; d++) begin
      int ch;
      ch = d % Channels;
      unique case (ds_state[d])
        DsBusy: begin
          if (ds_in[d] > 0) begin
            if (bus_die[ch] < 0) bus_die[ch] = d;
            if (bus_die[ch] == d && --ds_in[d] <= 0) bus_die[ch] = -1;
          end else if (ds_left[d] > 0) begin
            ds_left[d]--;
          end else if (ds_out[d] > 0) begin
            if (bus_die[ch] < 0) bus_die[ch] = d;
            if (bus_die[ch] == d && --ds_out[d] <= 0) bus_die[ch] = -1;
          end
          if (ds_in[d] <= 0 && ds_left[d] <= 0 && ds_out[d] <= 0) begin
            finish(ch, d, ds_serial[d], ds_cmd[d]);
            ds_state[d] = DsIdle;
            ds_last_cmd[d] = ds_cmd[d];
          end
        end
        DsSuspending: begin
          if (--ds_timer[d] <= 0) begin
            ds_state[d] = DsSuspended;
            ack(ch, d, ds_cmd[d], FlashSuspended);
          end
        end
        DsSuspended: begin
          if (ds_win[d]) begin
            if (--ds_win_left[d] <= 0) begin
              ds_win[d] = 1'b0;
              finish(ch, d, ds_win_serial[d], ds_win_cmd[d]);
            end
          end else if (flash_halt) begin
            ds_state[d] = DsBusy;
          end
        end
        DsResuming: begin
          if (--ds_timer[d] <= 0) begin
            ds_state[d] = DsBusy;
            ack(ch, d, ds_cmd[d], FlashResumed);
          end
        end
        default: ;
      endcase
    end
  endtask

  // Monitor: sample at the rising edge
  longint halt_fall;
  bit     all_idle_seen;
  bit     halt_prev;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(Watchdog)) begin
      $display("[%0d] ERROR watchdog expired", cycle);
      $display("TEST FAILED");
      $finish;
    end

    // Free count history
    if (free_count <= cfg.gc_start) begin
      last_free_low = cycle;
      if (free_low_since < 0) free_low_since = cycle;
    end else begin
      free_low_since = -1;
    end

    // Drain rules
    if (flash_halt && |fcmd_valid) error("command issued while halted");
    if (halt_prev && !flash_halt) begin
      if (!all_idle_seen) error("halt fell before every channel was idle together");
      halt_fall = cycle;
      for (int d = 0; d < Dies; d++) ds_free_at[d] = cycle - 1;
    end
    if (flash_halt && (&fch_idle)) all_idle_seen = 1'b1;
    if (drained != !flash_halt) error("drained is not the inverse of halt");
    if (|(req_ready & req_valid) && (!init_done || flash_halt)) error("enqueue before ready");
    halt_prev = flash_halt;

    // Enqueue handshakes
    if (rst_n) begin
      if (reserve_checks) begin
        for (int p = 0; p < Ports; p++) begin
          if (cpl_valid[p] && !offered_cpl_at.exists(int'(cpl[p].ctx))) begin
            offered_cpl_at[int'(cpl[p].ctx)] = cycle;
          end
        end
        other_held = held_count(1'b1);
        in_use = held_count(1'b0);
      end
      for (int p = 0; p < Ports; p++) begin
        if (req_valid[p] && send_q[p].size() > 0 && !offer_at.exists(send_q[p][0])) begin
          offer_at[send_q[p][0]] = cycle;
        end
      end
      for (int p = 0; p < Ports; p++) begin
        if (req_valid[p] && req_ready[p]) begin
          int s;
          s = send_q[p].pop_front();
          free_at_hs[s] = int'(Descriptors) - in_use;
          in_use++;
          if (reserve_checks && recs[s].req.cls != ClassHostRead) begin
            if (other_held >= other_limit(p)) begin
              error($sformatf(
                    "serial %0d of class %0d taken on port %0d while the other classes held %0d descriptors, limit %0d",
                    s,
                    recs[s].req.cls,
                    p,
                    other_held,
                    other_limit(
                        p
                    )
                    ));
            end
            other_held++;
          end
          presenting[p] = 1'b0;
          recs[s].accepted = 1'b1;
          recs[s].hs = cycle;
          queued[int'(recs[s].req.die)][int'(recs[s].req.cls)].push_back(s);
          begin
            int die;
            int cls;
            die = int'(recs[s].req.die);
            cls = int'(recs[s].req.cls);
            if (last_hs_at == cycle - 1 && last_hs_die == die && last_hs_cls == cls)
              cov_same_back++;
            if (last_hs_at == cycle - 1 && last_hs_die != die &&
                last_hs_die % Channels == die % Channels)
              cov_chan_spread++;
            last_hs_die = die;
            last_hs_cls = cls;
            last_hs_at = cycle;
            append_at[die][cls] = cycle;
          end
          outstanding++;
          accepted_total++;
          if (ds_state[int'(recs[s].req.die)] == DsBusy && ds_suspends[int'(recs[s].req.die)] == 4 &&
              recs[s].req.cls == ClassHostRead) begin
            cov_read_met_cap++;
            read_met_cap_serial.push_back(s);
          end
        end
      end
      if (req_valid != '0 && req_ready == '0 && init_done && !flash_halt &&
          !u_dut.alloc_valid) begin
        cov_pool_full++;
      end

      // Refused while a descriptor it may take is free
      if (reserve_checks) begin
        for (int p = 0; p < Ports; p++) begin
          bit may_take;
          may_take = 1'b0;
          if (req_valid[p] && !req_ready[p] && send_q[p].size() > 0 && init_done && !flash_halt)
          begin
            may_take = (int'(Descriptors) - in_use) > 0;
            if (recs[send_q[p][0]].req.cls != ClassHostRead && other_held >= other_limit(p))
              may_take = 1'b0;
          end
          stall_cycles[p] = may_take ? stall_cycles[p] + 1 : 0;
          if (stall_cycles[p] == ReleaseSlack + 1) begin
            error($sformatf(
                  "port %0d refused serial %0d of class %0d for %0d cycles with %0d descriptors free",
                  p,
                  send_q[p][0],
                  recs[send_q[p][0]].req.cls,
                  ReleaseSlack + 1,
                  int'(Descriptors) - in_use
                  ));
          end
        end
      end
    end

    // Port completions
    for (int p = 0; p < Ports; p++) begin
      if (cpl_valid[p] && cpl_ready[p]) begin
        int s;
        s = int'(cpl[p].ctx);
        if (!recs.exists(s)) begin
          error($sformatf("port %0d completion with unknown ctx %0d", p, s));
        end else if (recs[s].killed) begin
          error($sformatf("port %0d completion of serial %0d dropped by reset", p, s));
        end else if (recs[s].done) begin
          error($sformatf("port %0d duplicate completion of serial %0d", p, s));
        end else if (recs[s].port != p) begin
          error($sformatf("serial %0d completed on port %0d, enqueued on %0d", s, p, recs[s].port));
        end else if (!recs[s].want_valid) begin
          error($sformatf("serial %0d completed before its operation finished", s));
        end else if (cpl[p] != recs[s].expected) begin
          error($sformatf("serial %0d completion fields differ", s));
        end else begin
          recs[s].done = 1'b1;
          outstanding--;
          completed_total++;
          ident_owner.delete(recs[s].ident);
        end
      end
    end

    // Channel beats and completions. The pending table answers two cycles
    // after a read, with noise when nothing was read.
    for (int c = 0; c < Channels; c++) begin
      pend_rd_data[c] <= pend_rd_next[c];
      if (pend_rd_en[c]) begin
        pend_rd_next[c] <= pend_value(pend_rd_addr[c], c);
      end else begin
        pend_rd_next[c] <= pending_unit_t'({$urandom, $urandom, $urandom, $urandom});
      end

      // With the channel always ready, a program's unit beats follow one
      // another without a gap
      if (ready_pct == 100 && rst_n && !flash_halt && hdr_open[c] &&
          cur_hdr[c].op == FlashProgram && cur_units[c].size() > 0) begin
        if (fcmd_valid[c]) cov_streamed_beats++;
        else beat_gaps++;
      end

      if (flash_halt) begin
        hdr_open[c] = 1'b0;
        cur_units[c].delete();
      end
      if (fcmd_valid[c] && fcmd_ready[c]) begin
        if (!hdr_open[c]) begin
          if (!fcmd[c].header) begin
            error($sformatf("channel %0d unit beat without a header", c));
          end else begin
            begin
              int die;
              die = int'(fcmd[c].hdr.die) * Channels + c;
              if (fcmd[c].hdr.op == FlashProgram) check_channel_hold(c, last_hdr_at[c]);
              if (fcmd[c].hdr.op inside {FlashRead, FlashProgram, FlashErase}) begin
                for (int k = 0; k < Classes; k++) begin
                  if (queued[die][k].size() > 0 && append_at[die][k] + 4 >= cycle &&
                      append_at[die][k] > recs[queued[die][k][0]].hs)
                    cov_append_pop++;
                end
              end
              last_hdr_at[c] = cycle;
            end
            cur_hdr[c] = fcmd[c].hdr;
            cur_units[c].delete();
            hdr_open[c] = (fcmd[c].hdr.count != 0);
            if (!hdr_open[c]) dispatch(c, cur_hdr[c], cur_units[c], cycle);
          end
        end else begin
          if (fcmd[c].header) begin
            error($sformatf("channel %0d header inside a command", c));
            hdr_open[c] = 1'b0;
          end else begin
            cur_units[c].push_back(fcmd[c].unit);
            if (cur_units[c].size() == int'(cur_hdr[c].count)) begin
              hdr_open[c] = 1'b0;
              dispatch(c, cur_hdr[c], cur_units[c], cycle);
            end
          end
        end
      end
      if (fcpl_valid[c] && fcpl_ready[c]) begin
        flash_cpl_t done;
        int         die;
        done = cplq[c].pop_front();
        cpl_presenting[c] = 1'b0;
        die = int'(done.die) * Channels + c;
        if (flash_halt) begin
          cov_reset_discards++;
        end else if (done.status == FlashSuspended) begin
          ds_busy_end[die] = cycle;
        end else if (done.status != FlashResumed) begin
          if (ds_state[die] == DsSuspended) begin
            ds_busy_end[die] = cycle;
          end else begin
            ds_free_at[die] = cycle;
          end
        end
      end
    end

    advance_dies();
    for (int d = 0; d < Dies; d++) begin
      if (ds_suspends[d] >= 4 && ds_state[d] != DsIdle) cap_last[d] = cycle;
    end

    for (int c = 0; c < Channels; c++) begin
      bit idle;
      idle = (cplq[c].size() == 0) && !hdr_open[c];
      for (int k = 0; k < DiesPerChannel; k++) begin
        if (ds_state[k*Channels+c] != DsIdle) idle = 1'b0;
      end
      fch_idle[c] <= idle;
    end
  end

  // Driver: inputs change at the falling edge
  always @(negedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (!presenting[p] && send_q[p].size() > 0 && $urandom_range(0, 99) < valid_pct) begin
        presenting[p] = 1'b1;
      end
      req_valid[p] <= presenting[p];
      req[p]       <= presenting[p] ? recs[send_q[p][0]].req : die_req_t'($urandom);
      cpl_ready[p] <= ($urandom_range(0, 99) < cpl_ready_pct);
    end
    for (int c = 0; c < Channels; c++) begin
      fcmd_ready[c] <= ($urandom_range(0, 99) < ready_pct) && !fcmd_hold[c];
      if (!cpl_presenting[c] && cplq[c].size() > 0 && $urandom_range(0, 99) < fcpl_pct) begin
        cpl_presenting[c] = 1'b1;
      end
      fcpl_valid[c] <= cpl_presenting[c];
      fcpl[c] <= cpl_presenting[c] ? cplq[c][0] : flash_cpl_t'({$urandom, $urandom, $urandom});
    end
  end

  // Reset, mid-traffic or at the start. The die model keeps running.
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    kill_outstanding();
    cov_resets++;
    all_idle_seen = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_quiet(longint limit);
    longint start;
    start = cycle;
    while (outstanding != 0 || send_q_total() != 0) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        error($sformatf("traffic did not drain: %0d outstanding", outstanding));
        return;
      end
    end
  endtask

  // Descriptors held until the completion is offered at the port, by every
  // class or by the classes other than host read
  function automatic int held_count(bit other_only);
    int n;
    n = 0;
    foreach (recs[s]) begin
      if (recs[s].accepted && !recs[s].killed && !offered_cpl_at.exists(
              s
          ) && !(other_only && recs[s].req.cls == ClassHostRead))
        n++;
    end
    return n;
  endfunction

  function automatic int other_limit(int port);
    if (port == MapPortIndex) return int'(Descriptors - ReserveExpected);
    return int'(Descriptors - ReserveExpected - MapShareExpected);
  endfunction

  function automatic int send_q_total();
    int n;
    n = 0;
    for (int p = 0; p < Ports; p++) n += send_q[p].size();
    return n;
  endfunction

  task automatic wait_issued(int serial);
    while (!recs[serial].issued) @(posedge clk);
  endtask

  task automatic wait_done(int serial);
    while (!recs[serial].done) @(posedge clk);
  endtask

  function automatic void expect_order(int die, int serials[$], string what);
    int first;
    first = -1;
    foreach (issue_log[die][i]) begin
      if (issue_log[die][i] == serials[0]) first = i;
    end
    if (first < 0 || first + serials.size() > issue_log[die].size()) begin
      error($sformatf("%s: issue log of die %0d too short", what, die));
      return;
    end
    foreach (serials[i]) begin
      if (issue_log[die][first+i] != serials[i]) begin
        error($sformatf(
              "%s: position %0d at die %0d is serial %0d, expected %0d",
              what,
              i,
              die,
              issue_log[die][first+i],
              serials[i]
              ));
      end
    end
  endfunction

  // Random traffic on every port
  task automatic random_traffic(int requests);
    for (int n = 0; n < requests; n++) begin
      int port;
      int die;
      int pick;
      op_class_e cls;
      pick = $urandom_range(0, 99);
      port = (pick < 35) ? 0 : (pick < 50) ? 1 : (pick < 80) ? 2 : (pick < 88) ? 3 : 4;
      die  = $urandom_range(0, Dies - 1);
      unique case (port)
        0: cls = ClassHostRead;
        1: cls = ClassGcRead;
        2: cls = ($urandom_range(0, 1) != 0) ? ClassHostProg : ClassGcProg;
        3: cls = ClassErase;
        default: cls = op_class_e'($urandom_range(0, 3));
      endcase
      void'(make_request(port, cls, die, random_count()));
      while (send_q_total() > 24) @(posedge clk);
      if ($urandom_range(0, 3) == 0) wait_cycles($urandom_range(1, 40));
    end
  endtask

  // Directed sequences
  task automatic directed();
    int s0, s1, s2, s3, s4, s5, s6;
    int reads[$];
    int prog;

    // Latency of a host read at an idle die
    ready_pct = 100;
    cpl_ready_pct = 100;
    valid_pct = 100;
    lat_first_header = -1;
    s0 = make_request(0, ClassHostRead, 0, 1);
    begin
      longint hs_seen;
      longint vis_seen;
      hs_seen  = -1;
      vis_seen = -1;
      while (!recs[s0].issued) begin
        @(posedge clk);
        if (recs[s0].accepted && hs_seen < 0) hs_seen = recs[s0].hs;
        if (hs_seen >= 0 && vis_seen < 0 && u_dut.g_chan[0].u_chan.u_lists.nonempty_q[0][ClassHostRead]) begin
          vis_seen = cycle;
        end
      end
      lat_visible = vis_seen - hs_seen;
    end
    wait_done(s0);
    $display("measured: enqueue handshake to queue visible %0d cycles", lat_visible);
    $display("measured: enqueue handshake to first header beat %0d cycles", lat_first_header);

    // Class order behind a running erase
    t_erase = 1500;
    s0 = make_request(3, ClassErase, 1, 0);
    wait_issued(s0);
    s1 = make_request(2, ClassGcProg, 1, 8);
    s2 = make_request(2, ClassHostProg, 1, 12);
    s3 = make_request(1, ClassGcRead, 1, 1);
    s4 = make_request(3, ClassErase, 1, 0);
    s5 = make_request(2, ClassHostProg, 1, 4);
    wait_quiet(20000);
    expect_order(1, '{s0, s3, s2, s5, s1, s4}, "class order");

    // GC read during a program opens no window
    t_prog = 800;
    s0 = make_request(2, ClassHostProg, 2, 24);
    wait_issued(s0);
    s1 = make_request(1, ClassGcRead, 2, 1);
    wait_quiet(20000);
    expect_order(2, '{s0, s1}, "GC read waits");
    if (recs[s0].suspends != 0) error("GC read opened a suspend window");

    // Suspend cap: five bursts of host reads during one program
    t_prog = 6000;
    cfg.suspend_hold = 16'd20;
    cfg.suspend_hold_last = 16'd60;
    prog = make_request(2, ClassGcProg, 3, 24);
    wait_issued(prog);
    for (int burst = 0; burst < 5; burst++) begin
      wait_cycles(120 + 60 * burst);
      for (int r = 0; r < 2; r++) reads.push_back(make_request(0, ClassHostRead, 3, 1));
    end
    wait_quiet(40000);
    if (recs[prog].suspends != 4) begin
      error($sformatf("program was suspended %0d times, expected 4", recs[prog].suspends));
    end
    if (cov_read_met_cap == 0) error("no host read met an operation suspended 4 times");
    foreach (read_met_cap_serial[i]) begin
      if (recs[read_met_cap_serial[i]].issue_at < recs[prog].done_at) begin
        error($sformatf("read %0d passed an operation suspended 4 times", read_met_cap_serial[i]));
      end
    end

    // Host reads that keep arriving within the hold keep a window open only
    // until the program's windows have been idle for four last hold times in
    // all. The program then resumes, and later reads open new windows.
    begin
      int    saved_read;
      int    window_reads[$];
      saved_read = t_read;
      t_read = 40;
      t_prog = 4000;
      cfg.suspend_hold = 16'd200;
      cfg.suspend_hold_last = 16'd500;
      prog = make_request(2, ClassHostProg, 1, 24);
      wait_issued(prog);
      wait_cycles(100);
      for (int r = 0; r < 40; r++) begin
        window_reads.push_back(make_request(0, ClassHostRead, 1, 1));
        wait_cycles(150);
      end
      wait_quiet(40000);
      if (recs[prog].suspends < 2) begin
        error($sformatf("reads 150 cycles apart kept the program suspended %0d times",
                        recs[prog].suspends));
      end
      $display("measured: reads 150 cycles apart, %0d suspends, program done %0d cycles after its issue, longest idle of an operation's windows %0d",
               recs[prog].suspends, recs[prog].done_at - recs[prog].issue_at, cov_window_idle_max);
      t_read = saved_read;
      cfg.suspend_hold = 16'd20;
      cfg.suspend_hold_last = 16'd60;
    end

    // Erase age limit
    t_prog = 400;
    cfg.erase_age_limit = 32'd300;
    s0 = make_request(2, ClassHostProg, 0, 4);
    wait_issued(s0);
    s1 = make_request(3, ClassErase, 0, 0);
    s2 = make_request(2, ClassHostProg, 0, 4);
    s3 = make_request(2, ClassGcProg, 0, 4);
    wait_quiet(20000);
    expect_order(0, '{s0, s1, s2, s3}, "aged erase");

    // Erase ahead of programs at a low free count
    cfg.erase_age_limit = 32'd100000;
    free_count = cfg.gc_start;
    s0 = make_request(2, ClassHostProg, 0, 4);
    wait_issued(s0);
    s2 = make_request(2, ClassHostProg, 0, 4);
    s1 = make_request(3, ClassErase, 0, 0);
    wait_quiet(20000);
    expect_order(0, '{s0, s1, s2}, "erase at low free count");
    free_count = cfg.gc_start + 4;
    s0 = make_request(2, ClassHostProg, 0, 4);
    wait_issued(s0);
    s1 = make_request(3, ClassErase, 0, 0);
    s2 = make_request(2, ClassHostProg, 0, 4);
    wait_quiet(20000);
    expect_order(0, '{s0, s2, s1}, "erase last when calm");

    // No program starts on a channel while a host read waits behind a read
    // in flight there. Dies 0 and 2 share channel 0.
    begin
      int saved_read;
      saved_read = t_read;
      t_read = 300;
      s0 = make_request(0, ClassHostRead, 0, 1);
      wait_issued(s0);
      s1 = make_request(0, ClassHostRead, 0, 1);
      wait_cycles(20);
      s2 = make_request(2, ClassHostProg, 2, 24);
      wait_quiet(20000);
      if (recs[s2].issue_at <= recs[s0].done_at) begin
        error($sformatf(
              "program at die 2 issued at %0d, before the read ahead of a host read ended at %0d",
              recs[s2].issue_at,
              recs[s0].done_at
              ));
      end
      if (recs[s2].issue_at < recs[s1].issue_at) begin
        error("program at die 2 went ahead of the queued host read at die 0");
      end
      t_read = saved_read;
    end

    // A program transfer longer than tR. Host reads come in chains at die
    // 0 while die 2 of the same channel has programs queued, and each chain
    // starts once no transfer is on the bus. No program may start inside a
    // chain, so every host read waits at most one read of its die, and the
    // programs go between the chains.
    begin
      int     progs[$];
      int     chain_last[$];
      longint bound;
      longint chain_start[$];
      t_read = 100;
      t_xfer = 20;
      t_prog = 600;
      bound = longint'(t_suspend + t_read + t_xfer + IssueSlack);
      read_wait_max = 0;
      read_wait_count = 0;
      for (int n = 0; n < 4; n++) progs.push_back(make_request(2, ClassHostProg, 2, 24));
      for (int chain = 0; chain < 3; chain++) begin
        int last;
        while (bus_die[0] >= 0 || ds_in[2] > 0) @(posedge clk);
        chain_start.push_back(cycle);
        reads.delete();
        for (int r = 0; r < 2; r++) reads.push_back(make_request(0, ClassHostRead, 0, 1));
        for (int r = 0; r < 5; r++) begin
          wait_cycles(60);
          reads.push_back(make_request(0, ClassHostRead, 0, 1));
        end
        last = reads[$];
        wait_done(last);
        chain_last.push_back(last);
        wait_cycles(400);
      end
      wait_quiet(40000);
      $display("measured: transfer longer than tR, %0d host reads, longest wait %0d cycles",
               read_wait_count, read_wait_max);
      if (read_wait_max > bound) begin
        error($sformatf("host read waited %0d cycles with a long transfer, bound %0d",
                        read_wait_max, bound));
      end
      foreach (progs[i]) begin
        foreach (chain_start[c]) begin
          if (recs[progs[i]].issue_at > chain_start[c] &&
              recs[progs[i]].issue_at < recs[chain_last[c]].issue_at) begin
            error($sformatf("program %0d started inside host read chain %0d", progs[i], c));
          end
        end
      end
      foreach (chain_last[c]) begin
        bit between;
        between = 1'b0;
        foreach (progs[i]) begin
          if (recs[progs[i]].issue_at > recs[chain_last[c]].issue_at &&
              (c + 1 == chain_start.size() || recs[progs[i]].issue_at < chain_start[c+1]))
            between = 1'b1;
        end
        if (!between) error($sformatf("no program started after host read chain %0d", c));
      end
      t_xfer = 0;
      t_read = 40;
    end

    // Pool full: long programs, more requests than descriptors
    t_prog = 4000;
    for (int n = 0; n < Descriptors + 8; n++) begin
      void'(make_request(2, ClassGcProg, n % Dies, 2));
    end
    wait_cycles(3000);
    if (outstanding != Descriptors - aqf_diesched_pkg::HostReadReserve -
            aqf_diesched_pkg::MapPortShare) begin
      error($sformatf("pool full: %0d accepted and outstanding, expected %0d", outstanding,
                      Descriptors - aqf_diesched_pkg::HostReadReserve -
                      aqf_diesched_pkg::MapPortShare));
    end
    wait_quiet(100000);

    // Reset with suspended programs and queued work
    t_prog = 3000;
    t_read = 60;
    cfg.suspend_hold = 16'd200;
    for (int d = 0; d < Dies; d++) void'(make_request(2, ClassHostProg, d, 24));
    wait_cycles(400);
    for (int d = 0; d < Dies; d++) void'(make_request(0, ClassHostRead, d, 1));
    for (int d = 0; d < Dies; d++) void'(make_request(3, ClassErase, d, 0));
    wait_cycles(150);
    apply_reset(3);
    t_read = 40;
    cfg.suspend_hold = 16'd20;
    wait_cycles(20);
    s0 = make_request(0, ClassHostRead, 2, 1);
    wait_quiet(40000);
  endtask

  function automatic int port_for(int cls);
    unique case (cls)
      ClassHostRead: return 0;
      ClassGcRead: return 1;
      ClassHostProg: return 2;
      ClassErase: return 3;
      default: return 4;
    endcase
  endfunction

  function automatic int class_count(int cls);
    if (cls == ClassErase) return 0;
    if (cls == ClassHostRead || cls == ClassGcRead) return 1;
    return random_count();
  endfunction

  // Every class of every die, back-to-back appends to one die and class,
  // and appends to every die of one channel in consecutive cycles, all
  // while the dies pop and issue
  task automatic every_test();
    t_read = 40;
    t_prog = 300;
    t_erase = 700;
    t_suspend = 8;
    t_resume = 4;
    fail_pct = 3;
    ready_pct = 80;
    cpl_ready_pct = 80;
    fcpl_pct = 70;
    valid_pct = 100;
    cfg.suspend_hold = 16'd10;
    cfg.suspend_hold_last = 16'd40;
    cfg.erase_age_limit = 32'd1500;
    for (int round = 0; round < 8; round++) begin
      int die;
      int cls;
      int channel;

      // All five classes of every die
      for (int d = 0; d < Dies; d++) begin
        for (int c = 0; c < Classes; c++) begin
          void'(make_request(port_for(c), class_of(c), d, class_count(c)));
        end
      end
      wait_cycles($urandom_range(20, 200));

      // One die and class on consecutive cycles, from one port
      die = $urandom_range(0, Dies - 1);
      cls = $urandom_range(0, Classes - 1);
      while (send_q_total() > 0) @(posedge clk);
      for (int n = 0; n < 6; n++) begin
        void'(make_request(port_for(cls), class_of(cls), die, class_count(cls)));
      end
      while (send_q_total() > 0) @(posedge clk);

      // Every die of one channel, one port each, offered together
      channel = round % Channels;
      for (int n = 0; n < 3; n++) begin
        for (int p = 0; p < Ports; p++) begin
          int k;
          int c;
          k = (p + n) % DiesPerChannel;
          c = p;
          if (p == 2) c = ClassHostProg;
          if (p == 3) c = ClassErase;
          if (p == 4) c = $urandom_range(0, Classes - 1);
          void'(make_request(p, class_of(c), k * Channels + channel, class_count(c)));
        end
      end
      wait_cycles($urandom_range(50, 400));

      // A chain of host reads on one die while programs wait on the other
      // die of its channel
      for (int n = 0; n < 3; n++) begin
        void'(make_request(4, ClassGcProg, Channels + channel, random_count()));
      end
      for (int r = 0; r < 8; r++) begin
        void'(make_request(0, ClassHostRead, channel, 1));
        wait_cycles($urandom_range(5, 30));
      end
      wait_cycles($urandom_range(50, 200));

      // Host reads into dies that run programs, for suspends
      for (int d = 0; d < Dies; d++) void'(make_request(2, ClassHostProg, d, UnitsPerProgram));
      wait_cycles(60);
      for (int d = 0; d < Dies; d++) begin
        for (int r = 0; r < 2; r++) void'(make_request(0, ClassHostRead, d, 1));
      end
      wait_cycles($urandom_range(100, 600));
    end
    wait_quiet(200000);
  endtask

  // Host-read reserve: a host read meets a long erase at die 0 while GC
  // reads queued behind the erase hold the pool down to the reserve
  task automatic reserve_test();
    int     erase;
    int     gc_reads   [$];
    int     first_read;
    int     map_read;
    int     map_gc;
    int     gc_read;
    int     held       [$];
    int     late_read;
    int     taken;
    longint last_taken;
    longint bound;
    longint start;
    longint first_cpl;

    t_read = 40;
    t_erase = 10000;
    t_suspend = 50;
    t_resume = 4;
    cfg.suspend_hold = 16'd200;
    cfg.suspend_hold_last = 16'd800;
    reserve_checks = 1'b1;

    // The steps below count on the map port having no share of its own
    if (MapShareExpected != 0) begin
      error("the reserve sequence is written for a build without a map port share");
      return;
    end

    // Erase at die 0, then a full pool's worth of GC reads behind it
    erase = make_request(3, ClassErase, 0, 0);
    wait_issued(erase);
    for (int n = 0; n < Descriptors; n++) begin
      gc_reads.push_back(make_request(1, ClassGcRead, 0, 1));
    end

    // The GC-read port has stopped once it takes nothing for 200 cycles
    start = cycle;
    do begin
      wait_cycles(20);
      taken = 0;
      last_taken = start;
      foreach (gc_reads[i]) begin
        if (recs[gc_reads[i]].accepted) begin
          taken++;
          if (recs[gc_reads[i]].hs > last_taken) last_taken = recs[gc_reads[i]].hs;
        end
      end
    end while (cycle - last_taken < 200);
    $display("GC reads taken beside the erase at die 0: %0d of %0d offered, expected %0d", taken,
             gc_reads.size(), other_limit(1) - 1);
    if (recs[erase].done_at != 0) error("the erase at die 0 ended while the pool filled");
    if (taken != other_limit(1) - 1) begin
      error($sformatf(
            "GC-read port took %0d GC reads beside one erase, expected %0d with a reserve of %0d",
            taken,
            other_limit(
                1
            ) - 1,
            ReserveExpected
            ));
    end

    // Host read to die 0: enqueued at once, the erase suspended, the read
    // issued in the window and completed to the host-read port
    first_read = make_request(0, ClassHostRead, 0, 1);
    start = cycle;
    while (!recs[first_read].done && cycle - start < 2000) @(posedge clk);
    if (!recs[first_read].accepted) begin
      error($sformatf(
            "host read to die 0 not enqueued in 2000 cycles while %0d GC reads and an erase held descriptors",
            taken
            ));
      $display("the rest of the reserve sequence is skipped");
      wait_quiet(100000);
      return;
    end
    if (recs[first_read].hs - offer_at[first_read] > 1) begin
      error($sformatf(
            "host read to die 0 waited %0d cycles at the enqueue arbitration",
            recs[first_read].hs - offer_at[first_read]
            ));
    end
    bound = longint'(EnqueueToHeader + t_suspend + IssueSlack);
    if (!recs[first_read].issued) begin
      error("host read to die 0 was enqueued but not issued in 2000 cycles");
    end else begin
      $display(
          "measured: host read to die 0 enqueued %0d cycles after its offer, suspend %0d and header %0d cycles after the enqueue (bound %0d)",
          recs[first_read].hs - offer_at[first_read], suspend_at[0] - recs[first_read].hs,
          recs[first_read].issue_at - recs[first_read].hs, bound);
      if (suspend_at[0] < recs[first_read].hs || suspend_at[0] > recs[first_read].issue_at) begin
        error($sformatf(
              "no suspend reached die 0 between the host read's enqueue at %0d and its header at %0d",
              recs[first_read].hs,
              recs[first_read].issue_at
              ));
      end
      if (recs[first_read].issue_at - recs[first_read].hs > bound) begin
        error($sformatf(
              "host read to die 0 issued %0d cycles after its enqueue, bound %0d",
              recs[first_read].issue_at - recs[first_read].hs,
              bound
              ));
      end
      if (recs[erase].done_at != 0 && recs[erase].done_at <= recs[first_read].issue_at) begin
        error("the erase at die 0 ended before the host read was issued");
      end
    end
    if (!recs[first_read].done) error("host read to die 0 did not complete to its port");
    if (recs[erase].suspends != 1) begin
      error($sformatf("erase at die 0 suspended %0d times for one host read", recs[erase].suspends
            ));
    end

    // A host read on the map port takes a reserve descriptor, and a GC read
    // on the same port does not
    map_read = make_request(4, ClassHostRead, 1, 1);
    start = cycle;
    while (!recs[map_read].done && cycle - start < 1000) @(posedge clk);
    if (!recs[map_read].accepted) begin
      error("host read on the map port refused with the reserve free");
    end else begin
      if (free_at_hs[map_read] > int'(ReserveExpected)) begin
        error($sformatf(
              "case not reached: %0d descriptors free at the map port's host read",
              free_at_hs[map_read]
              ));
      end
      if (recs[map_read].hs - offer_at[map_read] > Ports) begin
        error($sformatf(
              "host read on the map port waited %0d cycles at the arbitration",
              recs[map_read].hs - offer_at[map_read]
              ));
      end
      if (!recs[map_read].done) error("host read on the map port did not complete");
    end
    map_gc = make_request(4, ClassGcRead, 1, 1);
    wait_cycles(300);
    if (recs[map_gc].accepted) error("GC read on the map port taken with only the reserve free");
    if (!offer_at.exists(map_gc)) error("GC read on the map port was never offered");

    // Host reads to dies 1 and 3 take every reserve descriptor while
    // channel 1 takes no command, and the next host read waits until one of
    // them completes
    fcmd_hold[1] = 1'b1;
    for (int n = 0; n < ReserveExpected; n++) begin
      held.push_back(make_request(0, ClassHostRead, 1 + 2 * (n % DiesPerChannel), 1));
    end
    late_read = make_request(0, ClassHostRead, 1, 1);
    wait_cycles(300);
    foreach (held[i]) begin
      if (!recs[held[i]].accepted) begin
        error($sformatf(
              "host read %0d of %0d refused with a reserve descriptor free", i + 1, ReserveExpected
              ));
      end else if (recs[held[i]].hs - offer_at[held[i]] > 1) begin
        error($sformatf(
              "host read %0d of the reserve waited %0d cycles at the arbitration",
              i + 1,
              recs[held[i]].hs - offer_at[held[i]]
              ));
      end
      if (recs[held[i]].issued) error("case not reached: a host read issued on a held channel");
    end
    if (recs[held[$]].accepted && free_at_hs[held[$]] != 1) begin
      error($sformatf(
            "case not reached: %0d descriptors free at the last reserve host read",
            free_at_hs[held[$]]
            ));
    end
    if (recs[late_read].accepted) error("host read taken with every descriptor in use");
    if (recs[map_gc].accepted || send_q[1].size() == 0) begin
      error("a GC read was taken while host reads held the reserve");
    end
    if (recs[erase].done_at != 0) error("the erase at die 0 ended before the reserve was held");
    fcmd_hold[1] = 1'b0;
    start = cycle;
    while (!recs[late_read].accepted && cycle - start < 2000) @(posedge clk);
    first_cpl = -1;
    foreach (held[i]) begin
      if (offered_cpl_at.exists(held[i]) && (first_cpl < 0 || offered_cpl_at[held[i]] < first_cpl))
        first_cpl = offered_cpl_at[held[i]];
    end
    if (!recs[late_read].accepted) begin
      error("host read not taken in 2000 cycles after the reserve host reads were released");
    end else if (first_cpl < 0 || recs[late_read].hs <= first_cpl) begin
      error($sformatf(
            "host read taken at %0d before any reserve host read completed (first at %0d)",
            recs[late_read].hs,
            first_cpl
            ));
    end else begin
      $display("measured: host read taken %0d cycles after the first reserve host read completed",
               recs[late_read].hs - first_cpl);
      if (recs[late_read].hs - first_cpl > ReleaseSlack) begin
        error($sformatf(
              "host read taken %0d cycles after a descriptor was released, slack %0d",
              recs[late_read].hs - first_cpl,
              ReleaseSlack
              ));
      end
    end

    // The erase ends, the GC reads behind it release descriptors of the
    // other classes, and the GC reads still offered are taken
    wait_quiet(100000);
    foreach (gc_reads[i]) begin
      if (!recs[gc_reads[i]].done) error($sformatf("GC read %0d to die 0 never completed", i));
    end
    if (!recs[map_gc].done) error("GC read on the map port never completed");
    if (recs[map_gc].accepted && offered_cpl_at.exists(
            erase
        ) && recs[map_gc].hs <= offered_cpl_at[erase]) begin
      error("GC read on the map port taken before the erase freed its descriptor");
    end

    // Host reads may take more than the reserve. With channel 1 held they
    // fill all but two descriptors, and a GC read to die 0 is still taken
    // because the other classes hold none.
    fcmd_hold[1] = 1'b1;
    held.delete();
    for (int n = 0; n < Descriptors - 2; n++) begin
      held.push_back(make_request(0, ClassHostRead, 1 + 2 * (n % DiesPerChannel), 1));
    end
    start = cycle;
    while (send_q[0].size() > 0 && cycle - start < 2000) @(posedge clk);
    wait_cycles(20);
    taken = 0;
    foreach (held[i]) begin
      if (recs[held[i]].accepted && !recs[held[i]].issued) taken++;
    end
    if (taken != int'(Descriptors) - 2) begin
      error($sformatf(
            "%0d of %0d host reads held on channel 1 were taken and not issued",
            taken,
            Descriptors - 2
            ));
    end
    gc_read = make_request(1, ClassGcRead, 0, 1);
    start   = cycle;
    while (!recs[gc_read].accepted && cycle - start < 200) @(posedge clk);
    if (!recs[gc_read].accepted) begin
      error($sformatf(
            "GC read refused with %0d host reads and no request of another class holding descriptors",
            taken
            ));
    end else if (free_at_hs[gc_read] > int'(ReserveExpected)) begin
      error($sformatf("case not reached: %0d descriptors free at the GC read", free_at_hs[gc_read]
            ));
    end
    fcmd_hold[1] = 1'b0;
    wait_quiet(100000);
    reserve_finished = 1'b1;
  endtask

  // Map port share: with no channel taking a command, ports 1 to 3 fill the
  // limit of the other classes, the map port takes its share beyond it and
  // host reads take the reserve. Twice, with a release and drain between.
  bit map_share_finished;

  // Accepted requests of a list, once none was taken for 200 cycles
  task automatic wait_stopped(int serials[$], output int taken);
    longint start;
    longint last_taken;
    start = cycle;
    do begin
      wait_cycles(20);
      taken = 0;
      last_taken = start;
      foreach (serials[i]) begin
        if (recs[serials[i]].accepted) begin
          taken++;
          if (recs[serials[i]].hs > last_taken) last_taken = recs[serials[i]].hs;
        end
      end
    end while (cycle - last_taken < 200);
  endtask

  task automatic map_share_round(bit map_host_read);
    int     others         [$];
    int     map_gc         [$];
    int     next_gc;
    int     map_read;
    int     host_read;
    int     taken;
    int     other_expected;
    longint start;

    other_expected = int'(Descriptors - ReserveExpected - MapShareExpected);
    for (int c = 0; c < Channels; c++) fcmd_hold[c] = 1'b1;

    // Ports 1 to 3 offered more than the pool
    for (int n = 0; n < Descriptors; n++) begin
      unique case (n % 3)
        0: others.push_back(make_request(1, ClassGcRead, n % Dies, 1));
        1: others.push_back(make_request(2, ClassHostProg, n % Dies, random_count()));
        default: others.push_back(make_request(3, ClassErase, n % Dies, 0));
      endcase
    end
    wait_stopped(others, taken);
    $display("other classes taken on ports 1 to 3: %0d of %0d offered, expected %0d", taken,
             others.size(), other_expected);
    if (taken != other_expected) begin
      error($sformatf(
            "ports 1 to 3 took %0d requests of other classes, expected %0d (pool %0d, reserve %0d, map share %0d)",
            taken,
            other_expected,
            Descriptors,
            ReserveExpected,
            MapShareExpected
            ));
    end
    if (held_count(1'b1) != taken) begin
      error(
          $sformatf(
          "%0d descriptors held by the other classes after %0d were taken", held_count(1'b1), taken
          ));
    end

    // GC reads on the map port take the share, then one more is offered,
    // behind a host read in the second round
    for (int n = 0; n < MapShareExpected; n++) begin
      map_gc.push_back(make_request(MapPortIndex, ClassGcRead, n % Dies, 1));
    end
    map_read = -1;
    if (map_host_read) map_read = make_request(MapPortIndex, ClassHostRead, 1, 1);
    next_gc = make_request(MapPortIndex, ClassGcRead, 2, 1);
    map_gc.push_back(next_gc);
    wait_stopped(map_gc, taken);
    $display("GC reads taken on the map port: %0d of %0d offered, expected %0d", taken,
             map_gc.size(), MapShareExpected);
    if (taken != int'(MapShareExpected)) begin
      error(
          $sformatf(
          "map port took %0d GC reads beyond the other ports, expected %0d", taken, MapShareExpected
          ));
    end
    if (recs[next_gc].accepted) begin
      error($sformatf(
            "GC read on the map port taken with the other classes holding %0d",
            other_expected + int'(MapShareExpected)
            ));
    end
    if (!offer_at.exists(next_gc)) error("the GC read past the map share was never offered");
    if (map_host_read) begin
      if (!recs[map_read].accepted) begin
        error("host read on the map port refused with the reserve free");
      end else if (free_at_hs[map_read] > int'(ReserveExpected)) begin
        error($sformatf(
              "case not reached: %0d descriptors free at the map port's host read",
              free_at_hs[map_read]
              ));
      end
    end

    // A host read on port 0 takes the reserve too
    host_read = make_request(0, ClassHostRead, 3, 1);
    start = cycle;
    while (!recs[host_read].accepted && cycle - start < 300) @(posedge clk);
    if (!recs[host_read].accepted) begin
      error("host read on port 0 refused with the reserve free");
    end else if (free_at_hs[host_read] > int'(ReserveExpected)) begin
      error(
          $sformatf(
          "case not reached: %0d descriptors free at the host read on port 0", free_at_hs[host_read]
          ));
    end
    wait_cycles(100);
    if (recs[next_gc].accepted) error("GC read past the map share taken while no channel ran");
    foreach (others[i]) begin
      if (recs[others[i]].issued) error("case not reached: a request issued on a held channel");
    end

    // Releases open the ports again, and every request completes
    for (int c = 0; c < Channels; c++) fcmd_hold[c] = 1'b0;
    wait_quiet(100000);
    foreach (others[i]) begin
      if (!recs[others[i]].done) error($sformatf("request %0d on ports 1 to 3 never completed", i));
    end
    foreach (map_gc[i]) begin
      if (!recs[map_gc[i]].done) error($sformatf("GC read %0d on the map port never completed", i));
    end
    if (map_host_read && !recs[map_read].done) error("host read on the map port never completed");
    if (!recs[host_read].done) error("host read on port 0 never completed");
  endtask

  task automatic map_share_test();
    int erase;
    int read;

    reserve_checks = 1'b1;
    map_share_round(1'b0);
    map_share_round(1'b1);

    // A host read suspends an erase, for the suspend check at the end
    t_erase = 3000;
    cfg.suspend_hold = 16'd200;
    erase = make_request(3, ClassErase, 0, 0);
    wait_issued(erase);
    read = make_request(0, ClassHostRead, 0, 1);
    wait_quiet(100000);
    if (recs[erase].suspends != 1) begin
      error($sformatf("erase at die 0 suspended %0d times for one host read", recs[erase].suspends
            ));
    end
    map_share_finished = 1'b1;
  endtask

  task automatic random_test();
    t_read = 40;
    t_prog = 300;
    t_erase = 700;
    t_suspend = 8;
    t_resume = 4;
    fail_pct = 5;
    ready_pct = 70;
    cpl_ready_pct = 70;
    fcpl_pct = 60;
    valid_pct = 60;
    cfg.suspend_hold = 16'd10;
    cfg.suspend_hold_last = 16'd40;
    cfg.erase_age_limit = 32'd1500;
    for (int phase = 0; phase < 3; phase++) begin
      fork
        random_traffic(700);
        begin
          for (int k = 0; k < 6; k++) begin
            wait_cycles($urandom_range(300, 2000));
            free_count = superblock_count_t'($urandom_range(0, 2 * cfg.gc_start));
          end
        end
      join
      if (phase < 2) begin
        wait_cycles($urandom_range(10, 300));
        apply_reset($urandom_range(1, 6));
      end
    end
    wait_quiet(100000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    next_serial = 1;
    next_ident = 0;
    outstanding = 0;
    halt_prev = 1'b1;
    all_idle_seen = 1'b0;
    free_low_since = -1;
    last_free_low = -1000;
    lat_first_header = -1;
    for (int d = 0; d < Dies; d++) begin
      ds_state[d] = DsIdle;
      ds_last_cmd[d] = -1;
      ds_free_at[d] = 0;
      ds_suspends[d] = 0;
      ds_in[d] = 0;
      ds_out[d] = 0;
      last_read_issue[d] = 0;
    end
    for (int c = 0; c < Channels; c++) bus_die[c] = -1;
    reserve_checks   = 1'b0;
    reserve_finished = 1'b0;
    map_share_finished = 1'b0;
    for (int p = 0; p < Ports; p++) stall_cycles[p] = 0;
    for (int c = 0; c < Channels; c++) fcmd_hold[c] = 1'b0;
    for (int d = 0; d < Dies; d++) suspend_at[d] = -1;
    for (int c = 0; c < Channels; c++) last_hdr_at[c] = 0;
    for (int d = 0; d < Dies; d++) begin
      cap_last[d] = -1000;
      for (int c = 0; c < Classes; c++) begin
        append_at[d][c]  = -1000;
        issued_per[d][c] = 0;
      end
    end
    issues_total = 0;
    last_hs_at = -10;
    last_hs_die = -1;
    last_hs_cls = -1;
    cov_same_back = 0;
    cov_chan_spread = 0;
    cov_append_pop = 0;
    hold_checks = 0;
    hold_reads_seen = 0;
    hold_binding = 0;
    read_wait_max = 0;
    read_wait_count = 0;
    t_xfer = 0;
    cfg = '0;
    cfg.gc_start = superblock_count_t'(DefaultGcStart);
    cfg.suspend_hold = 16'(DefaultSuspendHold);
    cfg.suspend_hold_last = 16'(DefaultSuspendHoldLast);
    cfg.erase_age_limit = 32'd100000;
    free_count = superblock_count_t'(DefaultGcStart + 4);
    t_read = 40;
    t_prog = 300;
    t_erase = 700;
    t_suspend = 8;
    t_resume = 4;
    fail_pct = 0;
    ready_pct = 100;
    cpl_ready_pct = 100;
    fcpl_pct = 100;
    valid_pct = 100;
    req_valid = '0;
    fcpl_valid = '0;
    fch_idle = '0;

    // Reset with a completion left over from before it
    #1 rst_n = 1'b0;
    cplq[0].push_back('{die: '0, cmd_id: cmd_id_t'(3), status: FlashPass, fail_planes: '0,
                      lpn: '0, seq: '0});
    ds_state[1] = DsBusy;
    ds_left[1] = 200;
    ds_cmd[1] = 5;
    ds_serial[1] = -1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "directed") begin
      fcpl_pct = 100;
      directed();
    end else if (test_name == "every") begin
      every_test();
    end else if (test_name == "host_reserve") begin
      reserve_test();
    end else if (test_name == "map_share") begin
      map_share_test();
    end else begin
      random_test();
    end

    // Final checks
    foreach (recs[s]) begin
      if (recs[s].accepted && !recs[s].done && !recs[s].killed) begin
        error($sformatf("serial %0d never completed", s));
      end
    end
    if (cov_reset_discards == 0) error("no completion was discarded in a drain");
    if (cov_suspends == 0) error("no suspend happened");
    if (beat_gaps != 0) error($sformatf("%0d gaps between the unit beats of a program", beat_gaps));
    if (test_name == "directed") begin
      if (cov_streamed_beats == 0) error("no program streamed its beats with the channel ready");
      if (cov_pool_full == 0) error("the pool never filled");
      if (cov_erase_aged == 0) error("no erase went ahead by age");
      if (cov_erase_free_low == 0) error("no erase went ahead at a low free count");
    end
    if (test_name == "every") begin
      for (int d = 0; d < Dies; d++) begin
        for (int c = 0; c < Classes; c++) begin
          if (issued_per[d][c] == 0)
            error($sformatf("die %0d issued no request of class %0d", d, c));
        end
      end
      if (issues_total != completed_total)
        error($sformatf(
              "%0d operations issued, %0d requests completed", issues_total, completed_total));
      if (cov_same_back == 0) error("no two appends to one die and class on consecutive cycles");
      if (cov_chan_spread == 0)
        error("no appends to two dies of one channel on consecutive cycles");
      if (cov_append_pop == 0) error("no append close to an issue from the same die");
      if (hold_binding == 0)
        error("no program waited at an idle die while host reads issued on its channel");
      if (hold_reads_seen == 0) error("no program header met a host read queued on its channel");
      $display("appends back to back %0d, across a channel %0d, beside an issue %0d",
               cov_same_back, cov_chan_spread, cov_append_pop);
      $display(
          "program headers checked for the channel hold %0d, host reads queued there %0d, programs waiting beside a host read issue %0d",
          hold_checks, hold_reads_seen, hold_binding);
    end
    if (test_name == "map_share" && !map_share_finished) begin
      error("the map port share sequence did not run to its end");
    end
    if (test_name == "host_reserve" || test_name == "map_share") begin
      if (test_name == "host_reserve" && !reserve_finished) begin
        error("the host-read reserve sequence did not run to its end");
      end
      if (accepted_total != next_serial - 1 || completed_total != accepted_total) begin
        error($sformatf(
              "%0d requests made, %0d accepted, %0d completed",
              next_serial - 1,
              accepted_total,
              completed_total
              ));
      end
      if (issues_total != completed_total) begin
        error($sformatf(
              "%0d operations issued, %0d requests completed", issues_total, completed_total));
      end
    end
    $display("requests accepted %0d, completed %0d, resets %0d, suspends %0d, fourth windows %0d",
             accepted_total, completed_total, cov_resets, cov_suspends, cov_windows_full);
    $display(
        "reads meeting a 4x suspended operation %0d, stale suspends %0d, discarded completions %0d",
        cov_read_met_cap, cov_stale_suspend, cov_reset_discards);
    $display("program beats streamed with the channel ready %0d, gaps %0d", cov_streamed_beats,
             beat_gaps);
    $display("cycles %0d, errors %0d", cycle, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
