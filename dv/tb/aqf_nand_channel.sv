// Flash channel sequencer model with its dies

module aqf_nand_channel
  import aqf_pkg::*;
  import aqf_tb_pkg::*;
#(
    parameter int unsigned Channel = 0
) (
    input  logic        clk_i,
    input  logic        halt_i,
    input  logic        fcmd_valid_i,
    output logic        fcmd_ready_o,
    input  flash_beat_t fcmd_i,
    output logic        fcpl_valid_o,
    input  logic        fcpl_ready_i,
    output flash_cpl_t  fcpl_o,
    output logic        idle_o
);

  localparam int PhaseBusIn = 0;
  localparam int PhaseArray = 1;
  localparam int PhaseBusOut = 2;
  localparam int ResumeDelay = 2;
  localparam int MaxSuspends = 4;

  // Die state
  aqf_flash_op running[DiesPerChannel];
  aqf_flash_op side_read[DiesPerChannel];
  bit resume_pending[DiesPerChannel];

  // Command receive
  aqf_flash_op receiving;
  bit receive_bad;

  // Channel bus
  aqf_flash_op bus_owner;

  // Completion queue
  flash_cpl_t cpl_queue[$];
  longint cpl_due[$];
  aqf_flash_op cpl_op[$];
  bit cpl_shown;

  // Beat offered on the command port, to tell a suspend that raced the
  // completion of its operation from a suspend of an idle die
  bit offer_held;
  flash_beat_t offer_beat;
  longint offer_start;
  aqf_flash_op last_done[DiesPerChannel];

  string name;

  initial begin
    name = $sformatf("nand%0d", Channel);
    fcmd_ready_o = 1'b0;
    fcpl_valid_o = 1'b0;
    fcpl_o = '0;
    idle_o = 1'b1;
    cpl_shown = 1'b0;
  end

  function automatic string op_text(aqf_flash_op op);
    return $sformatf("%s die %0d (global %0d) id %0d block %0d page %0d planes %b",
                     op.op.name(), op.die_in_channel, op.die, op.cmd_id, op.block, op.page,
                     op.planes);
  endfunction

  function automatic void fail(string msg);
    tb_error($sformatf("%s: %s", name, msg));
  endfunction

  function automatic void push_cpl(int die, cmd_id_t cmd_id, flash_status_e status,
                                   plane_mask_t fail_planes, logic [31:0] lpn,
                                   logic [47:0] seq, aqf_flash_op op);
    flash_cpl_t cpl;
    cpl.die = die_in_channel_t'(die);
    cpl.cmd_id = cmd_id;
    cpl.status = status;
    cpl.fail_planes = fail_planes;
    cpl.lpn = lpn;
    cpl.seq = seq;
    cpl_queue.push_back(cpl);
    cpl_due.push_back(cycle + $urandom_range(8));
    cpl_op.push_back(op);
  endfunction

  // Header checks
  function automatic bit check_program(aqf_flash_op op);
    int good = $countones(op.planes);
    bit ok = 1;
    if (good == 0) begin
      fail($sformatf("program with no plane: %s", op_text(op)));
      return 0;
    end
    if (op.page == SummaryPage) begin
      if (op.count != UnitsPerPage * good) begin
        fail($sformatf("summary program of %0d units: %s", op.count, op_text(op)));
        ok = 0;
      end
    end else if (op.page % PagesPerWordline == 0 && op.page < SummaryPage) begin
      if (op.count != PagesPerWordline * UnitsPerPage * good) begin
        fail($sformatf("word line program of %0d units: %s", op.count, op_text(op)));
        ok = 0;
      end
    end else begin
      fail($sformatf("program not at a word line or the summary page: %s", op_text(op)));
      ok = 0;
    end
    if (op.unit != 0) fail($sformatf("program from unit %0d: %s", op.unit, op_text(op)));

    for (int p = 0; p < Planes; p++) begin
      if (op.planes[p]) begin
        int expected = flash.next_page(op.die, p, op.block);
        if (op.page < expected) begin
          fail($sformatf("program of plane %0d page %0d, next page is %0d: %s", p, op.page,
                         expected, op_text(op)));
        end else if (op.page > expected) begin
          tb_info($sformatf("%s: plane %0d skips to page %0d from %0d", name, p, op.page,
                            expected));
        end
      end
    end
    return ok;
  endfunction

  function automatic void take_header(flash_header_t hdr);
    aqf_flash_op op = new();
    int d = int'(hdr.die);
    aqf_flash_op current;

    op.op = hdr.op;
    op.channel = Channel;
    op.die_in_channel = d;
    op.die = aqf_flash_array::global_die(Channel, d);
    op.cmd_id = hdr.cmd_id;
    op.planes = hdr.planes;
    op.block = int'(hdr.block);
    op.page = int'(hdr.page);
    op.unit = int'(hdr.unit);
    op.count = int'(hdr.count);
    op.issue_cycle = cycle;
    op.epoch = buffers.epoch;
    receive_bad = 0;

    if (d >= DiesPerChannel || op.block >= Superblocks) begin
      fail($sformatf("header out of range: %s", op_text(op)));
      receive_bad = 1;
    end
    current = running[d];
    op.die_busy = current != null;
    op.die_suspended = current != null && current.suspended;

    case (hdr.op)
      FlashRead: begin
        if (op.count != 1) begin
          fail($sformatf("read with count %0d: %s", op.count, op_text(op)));
          receive_bad = 1;
        end
        if ($countones(op.planes) != 1) begin
          fail($sformatf("read with plane mask not one-hot: %s", op_text(op)));
          receive_bad = 1;
        end
        if (current != null && !(current.suspended && side_read[d] == null)) begin
          fail($sformatf("read to a busy die: %s while %s runs", op_text(op),
                         op_text(current)));
          receive_bad = 1;
        end
      end
      FlashProgram, FlashErase: begin
        if (current != null) begin
          fail($sformatf("%s to a busy die while %s %s", op_text(op), op_text(current),
                         current.suspended ? "is suspended" : "runs"));
          receive_bad = 1;
        end
        if (hdr.op == FlashProgram) begin
          if (!receive_bad && !check_program(op)) receive_bad = 1;
        end else if (op.count != 0 || op.planes == '0) begin
          fail($sformatf("erase with count %0d: %s", op.count, op_text(op)));
          receive_bad = 1;
        end
      end
      FlashSuspend: begin
        take_suspend(op, current);
        return;
      end
      FlashResume: begin
        take_resume(op, current);
        return;
      end
      default: begin
        fail($sformatf("unknown op %0d", hdr.op));
        receive_bad = 1;
      end
    endcase

    if (op.count == 0) launch(op);
    else receiving = op;
  endfunction

  function automatic void take_suspend(aqf_flash_op op, aqf_flash_op current);
    if (op.count != 0) fail($sformatf("suspend with count %0d", op.count));
    if (current == null) begin
      aqf_flash_op done = last_done[op.die_in_channel];
      // The interface drops a suspend of an operation that has already
      // ended, however late the suspend comes
      if (done != null && done.cmd_id == op.cmd_id && done.op != FlashRead) begin
        tb_info($sformatf("%s: suspend offered at %0d came after the end of %s, dropped",
                          name, offer_start, op_text(done)));
      end else begin
        fail($sformatf("suspend of an idle die: %s", op_text(op)));
      end
      return;
    end
    if (current.cmd_id != op.cmd_id) begin
      fail($sformatf("suspend of id %0d while %s runs", op.cmd_id, op_text(current)));
      return;
    end
    if (current.finished) begin
      tb_info($sformatf("%s: suspend after the end of %s, dropped", name, op_text(current)));
      return;
    end
    if (current.op == FlashRead) begin
      fail($sformatf("suspend of a read: %s", op_text(current)));
      return;
    end
    if (current.suspended || current.suspend_wait > 0) begin
      fail($sformatf("suspend of a suspended operation: %s", op_text(current)));
      return;
    end
    if (current.suspends >= MaxSuspends) begin
      fail($sformatf("suspend number %0d of %s", current.suspends + 1, op_text(current)));
    end
    current.suspends++;
    current.suspend_wait = (flash.t_suspend > 0) ? flash.t_suspend : 1;
  endfunction

  function automatic void take_resume(aqf_flash_op op, aqf_flash_op current);
    int d = op.die_in_channel;
    if (op.count != 0) fail($sformatf("resume with count %0d", op.count));
    if (current == null || current.cmd_id != op.cmd_id || !current.suspended ||
        current.resume_wait > 0 || resume_pending[d]) begin
      fail($sformatf("resume of an operation that is not suspended: %s", op_text(op)));
      return;
    end
    if (side_read[d] != null) begin
      tb_info($sformatf("%s: resume of %s waits for the read on it", name, op_text(current)));
      resume_pending[d] = 1;
    end else begin
      current.resume_wait = ResumeDelay;
    end
  endfunction

  function automatic void take_unit(flash_unit_t unit);
    longint token = 0;
    aqf_image image;
    int handle = int'(unit.handle);

    receiving.beats.push_back(unit);
    if (receiving.op == FlashProgram) begin
      if (handle == buffers.pad_handle) begin
        token = 0;
      end else if (!buffers.held(handle)) begin
        fail($sformatf("program from free handle %0d: %s", handle, op_text(receiving)));
      end else begin
        token = buffers.token_of(handle);
        image = buffers.image_of(handle);
      end
    end else if (receiving.op == FlashRead) begin
      receiving.to_host = unit.to_host;
      receiving.dest = host_dest_t'(unit.handle);
    end
    receiving.tokens.push_back(token);
    receiving.images.push_back(image);

    if (receiving.beats.size() == receiving.count) begin
      launch(receiving);
      receiving = null;
    end
  endfunction

  function automatic void launch(aqf_flash_op op);
    int d = op.die_in_channel;
    if (receive_bad) begin
      tb_info($sformatf("%s: dropped %s", name, op_text(op)));
      return;
    end
    op.start_cycle = cycle;
    case (op.op)
      FlashRead: begin
        op.phase = PhaseArray;
        op.remaining = (flash.t_read > 0) ? flash.t_read : 1;
        if (running[d] == null) running[d] = op;
        else side_read[d] = op;
      end
      FlashProgram: begin
        for (int p = 0; p < Planes; p++) begin
          if (op.planes[p]) begin
            flash.next_pages[flash.block_key(op.die, p, op.block)] =
                (op.page == SummaryPage) ? PagesPerBlock : op.page + PagesPerWordline;
          end
        end
        op.phase = PhaseBusIn;
        op.remaining = op.count * flash.t_transfer;
        if (op.remaining == 0) op.remaining = 1;
        running[d] = op;
      end
      default: begin
        op.phase = PhaseArray;
        op.remaining = (flash.t_erase > 0) ? flash.t_erase : 1;
        running[d] = op;
      end
    endcase
    flash.log.push_back(op);
  endfunction

  // Outcomes
  function automatic plane_mask_t random_fail(plane_mask_t planes, int ppm);
    plane_mask_t mask = '0;
    int pick;
    if (ppm == 0 || $urandom_range(999_999) >= ppm) return mask;
    pick = $urandom_range($countones(planes) - 1);
    for (int p = 0; p < Planes; p++) begin
      if (planes[p]) begin
        if (pick == 0) mask[p] = 1'b1;
        pick--;
      end
    end
    return mask;
  endfunction

  function automatic void finish(aqf_flash_op op);
    logic [31:0] lpn = '0;
    logic [47:0] seq = '0;
    plane_mask_t failed = '0;
    longint key;

    op.finished = 1;
    op.end_cycle = cycle;
    case (op.op)
      FlashRead: begin
        bit programmed;
        longint token;
        int plane = 0;
        for (int p = 0; p < Planes; p++) if (op.planes[p]) plane = p;
        void'(flash.get_unit(op.die, plane, op.block, op.page, op.unit, programmed, token, lpn,
                             seq));
        if (!programmed) begin
          tb_info($sformatf("%s: read of unprogrammed unit plane %0d unit %0d: %s", name,
                            plane, op.unit, op_text(op)));
          op.status = FlashUncorrectable;
        end else if (flash.is_uncorrectable(op.die, plane, op.block, op.page, op.unit) ||
                     (flash.read_fail_ppm > 0 &&
                      $urandom_range(999_999) < flash.read_fail_ppm)) begin
          op.status = FlashUncorrectable;
        end else begin
          op.status = FlashPass;
        end
        if (op.status != FlashPass) begin
          lpn = '0;
          seq = '0;
        end
        op.tokens[0] = token;
        if (op.status == FlashPass && !op.to_host && op.epoch == buffers.epoch) begin
          int handle = int'(op.beats[0].handle);
          if (!buffers.held(handle)) begin
            fail($sformatf("read into free handle %0d: %s", handle, op_text(op)));
          end else begin
            buffers.load(handle, token, flash.get_image(op.die, plane, op.block, op.page,
                                                         op.unit));
          end
        end
      end

      FlashProgram: begin
        key = flash.page_key(op.die, op.block, op.page);
        if (flash.program_fails.exists(key)) begin
          failed = flash.program_fails[key] & op.planes;
          flash.program_fails.delete(key);
        end
        failed |= random_fail(op.planes, flash.program_fail_ppm);
        for (int beat = 0; beat < op.beats.size(); beat++) begin
          int page_offset;
          int plane;
          int unit;
          program_unit_place(op.planes, beat, page_offset, plane, unit);
          if (failed[plane]) begin
            flash.mark_failed(op.die, plane, op.block, op.page + page_offset, unit);
          end else begin
            flash.store(op.die, plane, op.block, op.page + page_offset, unit, op.tokens[beat],
                        op.beats[beat].lpn, op.beats[beat].seq, op.images[beat]);
          end
        end
        op.status = (failed != '0) ? FlashProgramFail : FlashPass;
      end

      default: begin
        key = flash.block_key(op.die, 0, op.block);
        if (flash.erase_fails.exists(key)) begin
          failed = flash.erase_fails[key] & op.planes;
          flash.erase_fails.delete(key);
        end
        failed |= random_fail(op.planes, flash.erase_fail_ppm);
        for (int p = 0; p < Planes; p++) begin
          if (op.planes[p] && !failed[p]) flash.erase_block(op.die, p, op.block);
        end
        op.status = (failed != '0) ? FlashEraseFail : FlashPass;
      end
    endcase
    op.fail_planes = failed;
    if (op.status != FlashPass) tb_info($sformatf("%s: %s ends %s planes %b", name,
                                                  op_text(op), op.status.name(), failed));
    push_cpl(op.die_in_channel, op.cmd_id, op.status, failed, lpn, seq, op);
  endfunction

  // One cycle of a running operation
  function automatic void advance(aqf_flash_op op);
    if (op == null || op.finished) return;

    if (op.suspend_wait > 0) begin
      op.suspend_wait--;
      if (op.suspend_wait == 0) begin
        op.suspended = 1;
        push_cpl(op.die_in_channel, op.cmd_id, FlashSuspended, '0, '0, '0, null);
      end
    end
    if (op.resume_wait > 0) begin
      op.resume_wait--;
      if (op.resume_wait == 0) begin
        op.suspended = 0;
        op.resumes++;
        push_cpl(op.die_in_channel, op.cmd_id, FlashResumed, '0, '0, '0, null);
      end
    end

    case (op.phase)
      PhaseBusIn, PhaseBusOut: begin
        if (bus_owner == null) bus_owner = op;
        if (bus_owner == op) begin
          op.remaining--;
          if (op.remaining <= 0) begin
            bus_owner = null;
            if (op.phase == PhaseBusIn) begin
              op.phase = PhaseArray;
              op.remaining = (flash.t_program > 0) ? flash.t_program : 1;
            end else begin
              finish(op);
            end
          end
        end
      end
      default: begin
        if (!op.suspended && op.suspend_wait == 0) begin
          op.remaining--;
          if (op.remaining <= 0) begin
            if (op.hold_end) begin
              op.remaining = 1;
              op.holding = 1;
            end else if (op.op == FlashRead) begin
              op.phase = PhaseBusOut;
              op.remaining = (flash.t_transfer > 0) ? flash.t_transfer : 1;
            end else begin
              finish(op);
            end
          end
        end
      end
    endcase
  endfunction

  function automatic bit all_idle();
    if (receiving != null || cpl_queue.size() != 0) return 0;
    for (int d = 0; d < DiesPerChannel; d++) begin
      if (running[d] != null || side_read[d] != null) return 0;
    end
    return 1;
  endfunction

  always @(posedge clk_i) begin
    // Completion handshake
    if (fcpl_valid_o && fcpl_ready_i) begin
      automatic aqf_flash_op done = cpl_op.pop_front();
      void'(cpl_queue.pop_front());
      void'(cpl_due.pop_front());
      cpl_shown = 0;
      if (done != null) begin
        automatic int d = done.die_in_channel;
        done.complete_cycle = cycle;
        if (running[d] == done) running[d] = null;
        if (side_read[d] == done) side_read[d] = null;
        last_done[d] = done;
      end
    end

    // Dies
    for (int d = 0; d < DiesPerChannel; d++) begin
      advance(side_read[d]);
      if (resume_pending[d] && (side_read[d] == null || side_read[d].finished)) begin
        resume_pending[d] = 0;
        if (running[d] != null) running[d].resume_wait = ResumeDelay;
      end
      advance(running[d]);
    end

    // Command beats
    if (offer_held && (!fcmd_valid_i || fcmd_i != offer_beat)) begin
      fail($sformatf("command beat %s before ready", fcmd_valid_i ? "changed" : "dropped"));
    end
    if (fcmd_valid_i && !offer_held) offer_start = cycle;
    offer_held = fcmd_valid_i && !fcmd_ready_o;
    offer_beat = fcmd_i;
    if (fcmd_valid_i && fcmd_ready_o) begin
      if (halt_i) begin
        fail("command beat while flash_halt_o is high");
      end else if (fcmd_i.header) begin
        if (receiving != null) begin
          fail($sformatf("header after %0d of %0d unit beats: %s", receiving.beats.size(),
                         receiving.count, op_text(receiving)));
          receiving = null;
        end
        take_header(fcmd_i.hdr);
      end else if (receiving == null) begin
        fail("unit beat without a header");
      end else begin
        take_unit(fcmd_i.unit);
      end
    end

    // Halt drops a partial command and lets suspended operations finish
    if (halt_i) begin
      if (receiving != null) begin
        tb_info($sformatf("%s: halt drops %s", name, op_text(receiving)));
        receiving = null;
      end
      for (int d = 0; d < DiesPerChannel; d++) begin
        if (running[d] != null && side_read[d] == null &&
            (running[d].suspended || running[d].suspend_wait > 0)) begin
          running[d].suspended = 0;
          running[d].suspend_wait = 0;
          running[d].resume_wait = 0;
          resume_pending[d] = 0;
        end
      end
    end

    // Completion out
    if (!cpl_shown && cpl_queue.size() != 0 && cpl_due[0] <= cycle) begin
      automatic aqf_flash_op head = cpl_op[0];
      cpl_shown = 1;
      fcpl_valid_o <= 1'b1;
      fcpl_o <= cpl_queue[0];
      if (head != null && head.op == FlashRead && head.to_host && head.status == FlashPass &&
          head.epoch == buffers.epoch) begin
        notify_read_data(head.dest, head.tokens[0], 1'b0, 1'b1, cpl_queue[0].seq,
                         cpl_queue[0].lpn);
      end
    end else if (!cpl_shown) begin
      fcpl_valid_o <= 1'b0;
    end

    fcmd_ready_o <= !chance(flash.stall_percent);
    idle_o <= all_idle();
  end

endmodule
