// Shared state of the top-level testbench models

package aqf_tb_pkg;
  import aqf_pkg::*;

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegGeometry0 = 12'h004;
  localparam logic [11:0] RegGeometry1 = 12'h008;
  localparam logic [11:0] RegGeometry2 = 12'h00C;
  localparam logic [11:0] RegCtrl = 12'h010;
  localparam logic [11:0] RegCmd = 12'h014;
  localparam logic [11:0] RegStatus = 12'h018;
  localparam logic [11:0] RegGcStart = 12'h020;
  localparam logic [11:0] RegGcStop = 12'h024;
  localparam logic [11:0] RegReserve = 12'h028;
  localparam logic [11:0] RegPadTimeout = 12'h02C;
  localparam logic [11:0] RegColdLength = 12'h030;
  localparam logic [11:0] RegSuspendHold = 12'h034;
  localparam logic [11:0] RegSuspendHoldLast = 12'h038;
  localparam logic [11:0] RegEraseAgeLimit = 12'h03C;
  localparam logic [11:0] RegWearThreshold = 12'h040;
  localparam logic [11:0] RegMinGoodBlocks = 12'h044;
  localparam logic [11:0] RegMapFootprint = 12'h048;
  localparam logic [11:0] RegPadHandle = 12'h04C;
  localparam logic [11:0] RegMapBaseLo = 12'h050;
  localparam logic [11:0] RegMapBaseHi = 12'h054;
  localparam logic [11:0] RegSeqNextLo = 12'h060;
  localparam logic [11:0] RegSeqNextHi = 12'h064;
  localparam logic [11:0] RegFreeCount = 12'h070;
  localparam logic [11:0] RegEraseSpread = 12'h074;
  localparam logic [11:0] RegEraseRefused = 12'h078;
  localparam logic [11:0] RegHostUnitsLo = 12'h080;
  localparam logic [11:0] RegHostUnitsHi = 12'h084;
  localparam logic [11:0] RegNandUnitsLo = 12'h088;
  localparam logic [11:0] RegNandUnitsHi = 12'h08C;
  localparam logic [11:0] RegStreamUnits = 12'h090;
  localparam logic [11:0] RegGcVictimValid = 12'h0A4;
  localparam logic [11:0] RegTblCtrl = 12'h0C0;
  localparam logic [11:0] RegTblIndex = 12'h0C4;
  localparam logic [11:0] RegTblData = 12'h0C8;
  localparam logic [11:0] RegMapCtrl = 12'h0D0;
  localparam logic [11:0] RegMapLpn = 12'h0D4;
  localparam logic [11:0] RegMapData = 12'h0D8;
  localparam logic [11:0] RegMapExpected = 12'h0DC;
  localparam logic [11:0] RegDirCtrl = 12'h0E0;
  localparam logic [11:0] RegDirIndex = 12'h0E4;
  localparam logic [11:0] RegDirData = 12'h0E8;
  localparam logic [11:0] RegIrqStatus = 12'h140;
  localparam logic [11:0] RegIrqMask = 12'h144;

  // Register fields
  localparam int unsigned CtrlEnable = 0;
  localparam int unsigned CmdFormat = 0;
  localparam int unsigned CmdErase = 1;
  localparam int unsigned CmdQuiesce = 2;
  localparam int unsigned StatusReady = 0;
  localparam int unsigned StatusFormatBusy = 1;
  localparam int unsigned StatusQuiesced = 2;
  localparam int unsigned StatusHostOpen = 3;

  localparam int unsigned BufWords = 4096 / (BufDataWidth / 8);

  // Cycle count and error reporting
  longint cycle;
  int unsigned errors;
  bit quiet;

  // While set, the models that share the block's reset keep a valid or a
  // ready raised on every stream they drive in reset, so a test can offer
  // transfers to a block in reset
  bit offer_in_reset;

  function automatic void tb_error(string msg);
    errors++;
    $display("ERROR: [%0d] %s", cycle, msg);
  endfunction

  function automatic void tb_info(string msg);
    if (!quiet) $display("INFO: [%0d] %s", cycle, msg);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Commands the block aborts, which take no write handles
  function automatic bit host_cmd_aborts(host_cmd_t cmd);
    longint unsigned last;
    last = longint'(cmd.lpn) + longint'(cmd.length);
    return cmd.length == 0 || cmd.length > MaxCommandUnits || last > LogicalUnits;
  endfunction

  // Observers
  virtual class aqf_observer;
    virtual function void on_accept(host_cmd_t cmd, longint cycle);
    endfunction
    virtual function void on_complete(host_cpl_t cpl, longint cycle);
    endfunction
    virtual function void on_read_data(host_dest_t dest, longint token, bit is_zero,
                                       bit from_flash, logic [47:0] spare_seq,
                                       logic [31:0] spare_lpn, longint cycle);
    endfunction
    virtual function void on_handle_release(int handle);
    endfunction
    virtual function void on_reset(longint cycle);
    endfunction
  endclass

  aqf_observer observers[$];

  function automatic void notify_accept(host_cmd_t cmd);
    foreach (observers[i]) observers[i].on_accept(cmd, cycle);
  endfunction

  function automatic void notify_complete(host_cpl_t cpl);
    foreach (observers[i]) observers[i].on_complete(cpl, cycle);
  endfunction

  function automatic void notify_read_data(host_dest_t dest, longint token, bit is_zero,
                                           bit from_flash, logic [47:0] spare_seq,
                                           logic [31:0] spare_lpn);
    foreach (observers[i]) begin
      observers[i].on_read_data(dest, token, is_zero, from_flash, spare_seq, spare_lpn, cycle);
    end
  endfunction

  function automatic void notify_handle_release(int handle);
    foreach (observers[i]) observers[i].on_handle_release(handle);
  endfunction

  function automatic void notify_reset();
    foreach (observers[i]) observers[i].on_reset(cycle);
  endfunction

  // 4 KiB image of a handle, by 32-byte word
  class aqf_image;
    logic [BufDataWidth-1:0] words[int];

    function aqf_image copy();
      copy = new();
      copy.words = words;
    endfunction
  endclass

  // Buffer handles
  typedef enum int {
    HandleFree,
    HandleWrite,
    HandleOwned,
    HandleOffered,
    HandlePad
  } handle_state_e;

  class aqf_buffer_pool;
    int              size;
    handle_state_e   state[];
    longint          token[];
    aqf_image        image[int];
    int              free_pool[$];
    int              pad_handle;
    longint          token_count;
    longint          token_base;

    // Bumped by every reset of the block, so operations started before it
    // leave the handles alone.
    int              epoch;

    int              allocations;
    int              releases;
    int              copies;
    int              zeros;

    function new();
      pad_handle = -1;
    endfunction

    // More free handles, numbered on from the last
    function void grow(int count);
      int first = size;
      size += count;
      state = new[size] (state);
      token = new[size] (token);
      for (int h = first; h < size; h++) begin
        state[h] = HandleFree;
        token[h] = 0;
        free_pool.push_back(h);
      end
    endfunction

    function void configure(int handles);
      size = handles;
      state = new[handles];
      token = new[handles];
      free_pool.delete();
      image.delete();
      for (int h = 0; h < handles; h++) begin
        state[h] = HandleFree;
        token[h] = 0;
        free_pool.push_back(h);
      end
      token_base = longint'($urandom_range(16'hFFFF, 1)) << 40;
    endfunction

    function longint next_token();
      token_count++;
      return token_base | token_count;
    endfunction

    function int available();
      return free_pool.size();
    endfunction

    // Returns -1 when the pool is empty
    function int allocate(handle_state_e use_as);
      int h;
      if (free_pool.size() == 0) return -1;
      h = free_pool.pop_front();
      state[h] = use_as;
      token[h] = next_token();
      image.delete(h);
      allocations++;
      return h;
    endfunction

    function int reserve_pad();
      if (pad_handle >= 0) return pad_handle;
      pad_handle = allocate(HandlePad);
      if (pad_handle >= 0) token[pad_handle] = 0;
      return pad_handle;
    endfunction

    function bit held(int h);
      return h >= 0 && h < size && state[h] != HandleFree && state[h] != HandleOffered;
    endfunction

    function void free(int h);
      state[h] = HandleFree;
      image.delete(h);
      free_pool.push_back(h);
    endfunction

    function longint token_of(int h);
      if (h < 0 || h >= size) return 0;
      return token[h];
    endfunction

    function logic [BufDataWidth-1:0] read_word(int h, int word);
      if (image.exists(h) && image[h].words.exists(word)) return image[h].words[word];
      return {(BufDataWidth / 64) {token[h]}};
    endfunction

    function void write_word(int h, int word, logic [BufDataWidth-1:0] data,
                             logic [BufMaskWidth-1:0] mask);
      logic [BufDataWidth-1:0] old;
      old = read_word(h, word);
      for (int b = 0; b < BufMaskWidth; b++) begin
        if (mask[b]) old[b*8+:8] = data[b*8+:8];
      end
      if (!image.exists(h)) image[h] = new();
      image[h].words[word] = old;
    endfunction

    // Contents taken by a program, and put back by a flash read
    function aqf_image image_of(int h);
      if (!image.exists(h)) return null;
      return image[h].copy();
    endfunction

    function void load(int h, longint unit_token, aqf_image unit_image);
      token[h] = unit_token;
      if (unit_image == null) image.delete(h);
      else image[h] = unit_image.copy();
    endfunction

    // Every handle back to the pool except the pad handle, after a reset
    function void reclaim();
      epoch++;
      for (int h = 0; h < size; h++) begin
        if (state[h] == HandleWrite || state[h] == HandleOwned) free(h);
      end
    endfunction

    // Write handles only. The block may keep a stock of owned handles, and
    // an open superblock holds its summary handles, so those are counted only.
    function int check_all_released();
      int count;
      int owned;
      for (int h = 0; h < size; h++) begin
        if (state[h] == HandleOwned) owned++;
        if (state[h] == HandleWrite) begin
          count++;
          if (count <= 20) tb_error($sformatf("buffer: write handle %0d never released", h));
        end
      end
      if (count > 20) tb_error($sformatf("buffer: %0d write handles never released", count));
      tb_info($sformatf("buffer: %0d owned handles held by the block", owned));
      return count;
    endfunction
  endclass

  aqf_buffer_pool buffers = new();

  // NAND operations, one record per read, program or erase
  class aqf_flash_op;
    flash_op_e     op;
    int            channel;
    int            die;
    int            die_in_channel;
    cmd_id_t       cmd_id;
    plane_mask_t   planes;
    int            block;
    int            page;
    int            unit;
    int            count;
    flash_unit_t   beats[$];
    longint        tokens[$];
    aqf_image      images[$];
    bit            to_host;
    host_dest_t    dest;
    int            epoch;

    longint        issue_cycle;
    longint        start_cycle;
    longint        end_cycle;
    longint        complete_cycle;
    flash_status_e status;
    plane_mask_t   fail_planes;
    bit            die_busy;
    bit            die_suspended;
    int            suspends;
    int            resumes;

    // Progress in the channel model
    int            remaining;
    int            phase;
    bit            suspended;
    int            suspend_wait;
    int            resume_wait;
    bit            finished;

    // Set by a test to keep the operation from ending its array time, and
    // set by the channel once the operation has reached that point
    bit            hold_end;
    bit            holding;
  endclass

  typedef struct {
    bit     programmed;
    longint token;
    logic [31:0] lpn;
    logic [47:0] seq;
  } aqf_unit_t;

  // Contents and history of every die
  class aqf_flash_array;
    aqf_unit_t     units[longint];
    aqf_image      images[longint];
    int            next_pages[longint];
    int            erases[longint];
    int            erase_max[int];
    bit            uncorrectable[longint];
    plane_mask_t   program_fails[longint];
    plane_mask_t   erase_fails[longint];
    aqf_flash_op   log[$];

    int            t_read;
    int            t_program;
    int            t_erase;
    int            t_suspend;
    int            t_transfer;
    int            stall_percent;
    int            program_fail_ppm;
    int            erase_fail_ppm;
    int            read_fail_ppm;

    function new();
      t_read = 200;
      t_program = 1500;
      t_erase = 4000;
      t_suspend = 50;
      t_transfer = 2;
    endfunction

    function void set_timing(int tr, int tprog, int tbers, int tsusp, int txfer);
      t_read = tr;
      t_program = tprog;
      t_erase = tbers;
      t_suspend = tsusp;
      t_transfer = txfer;
    endfunction

    // Keys
    function longint unit_key(int die, int plane, int block, int page, int unit);
      pua_t pua;
      pua.superblock = superblock_t'(block);
      pua.page = page_t'(page);
      pua.die = die_t'(die);
      pua.plane = plane_t'(plane);
      pua.unit = unit_t'(unit);
      return longint'(pua);
    endfunction

    function longint block_key(int die, int plane, int block);
      return (longint'(block) * Dies + die) * Planes + plane;
    endfunction

    function longint page_key(int die, int block, int page);
      return (longint'(block) * Dies + die) * PagesPerBlock + page;
    endfunction

    static function int global_die(int channel, int die_in_channel);
      return die_in_channel * Channels + channel;
    endfunction

    // Back door
    function bit get_unit(int die, int plane, int block, int page, int unit,
                          output bit programmed, output longint token,
                          output logic [31:0] lpn, output logic [47:0] seq);
      longint key = unit_key(die, plane, block, page, unit);
      programmed = 0;
      token = 0;
      lpn = '0;
      seq = '0;
      if (!units.exists(key)) return 0;
      programmed = units[key].programmed;
      token = units[key].token;
      lpn = units[key].lpn;
      seq = units[key].seq;
      return 1;
    endfunction

    function bit get_pua(pua_t pua, output bit programmed, output longint token,
                         output logic [31:0] lpn, output logic [47:0] seq);
      return get_unit(pua.die, pua.plane, pua.superblock, pua.page, pua.unit,
                      programmed, token, lpn, seq);
    endfunction

    function aqf_image get_image(int die, int plane, int block, int page, int unit);
      longint key = unit_key(die, plane, block, page, unit);
      return images.exists(key) ? images[key] : null;
    endfunction

    function int erase_count(int die, int plane, int block);
      longint key = block_key(die, plane, block);
      return erases.exists(key) ? erases[key] : 0;
    endfunction

    function int erase_count_seen(int block);
      return erase_max.exists(block) ? erase_max[block] : 0;
    endfunction

    function int next_page(int die, int plane, int block);
      longint key = block_key(die, plane, block);
      return next_pages.exists(key) ? next_pages[key] : 0;
    endfunction

    // Fault injection
    function void inject_program_fail(int die, int block, int page, plane_mask_t planes);
      program_fails[page_key(die, block, page)] = planes;
    endfunction

    function void inject_erase_fail(int die, int block, plane_mask_t planes);
      erase_fails[block_key(die, 0, block)] = planes;
    endfunction

    function void inject_uncorrectable(int die, int plane, int block, int page, int unit);
      uncorrectable[unit_key(die, plane, block, page, unit)] = 1;
    endfunction

    // Operations, applied when the die finishes them
    function void store(int die, int plane, int block, int page, int unit, longint token,
                        logic [31:0] lpn, logic [47:0] seq, aqf_image image);
      longint key = unit_key(die, plane, block, page, unit);
      aqf_unit_t entry;
      entry.programmed = 1;
      entry.token = token;
      entry.lpn = lpn;
      entry.seq = seq;
      units[key] = entry;
      if (image != null) images[key] = image;
      else images.delete(key);
    endfunction

    function void mark_failed(int die, int plane, int block, int page, int unit);
      longint key = unit_key(die, plane, block, page, unit);
      aqf_unit_t entry;
      entry.programmed = 0;
      entry.token = 0;
      entry.lpn = '0;
      entry.seq = '0;
      units[key] = entry;
      images.delete(key);
    endfunction

    function void erase_block(int die, int plane, int block);
      longint key = block_key(die, plane, block);
      for (int page = 0; page < PagesPerBlock; page++) begin
        for (int unit = 0; unit < UnitsPerPage; unit++) begin
          longint ukey = unit_key(die, plane, block, page, unit);
          units.delete(ukey);
          images.delete(ukey);
          uncorrectable.delete(ukey);
        end
      end
      next_pages[key] = 0;
      erases[key] = erase_count(die, plane, block) + 1;
      if (erases[key] > erase_count_seen(block)) erase_max[block] = erases[key];
    endfunction

    function bit is_uncorrectable(int die, int plane, int block, int page, int unit);
      longint key = unit_key(die, plane, block, page, unit);
      return uncorrectable.exists(key);
    endfunction

    // Latency report helpers
    function void host_reads(ref aqf_flash_op reads[$]);
      reads.delete();
      foreach (log[i]) if (log[i].op == FlashRead && log[i].to_host) reads.push_back(log[i]);
    endfunction
  endclass

  aqf_flash_array flash = new();

  // Unit of a program beat: page first, then good plane, then unit
  function automatic void program_unit_place(plane_mask_t planes, int beat, output int page_offset,
                                             output int plane, output int unit);
    int good;
    int index;
    good = $countones(planes);
    page_offset = beat / (UnitsPerPage * good);
    index = (beat % (UnitsPerPage * good)) / UnitsPerPage;
    unit = beat % UnitsPerPage;
    plane = 0;
    for (int p = 0; p < Planes; p++) begin
      if (planes[p]) begin
        if (index == 0) begin
          plane = p;
          break;
        end
        index--;
      end
    end
  endfunction

endpackage
