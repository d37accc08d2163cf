// Block manager internal types

package aqf_blkmgr_pkg;

  import aqf_pkg::*;

  localparam int unsigned GoodWidth = $clog2(BlocksPerSuperblock + 1);
  localparam int unsigned EraseSlots = 4;
  localparam int unsigned SlotWidth = 2;
  localparam int unsigned SlotCountWidth = 3;
  localparam int unsigned DieCountWidth = $clog2(Dies + 1);
  localparam int unsigned RetiredWords = (BlocksPerSuperblock + 31) / 32;

  typedef logic [GoodWidth-1:0] good_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [DieCountWidth-1:0] die_count_t;
  typedef logic [RetiredWords*32-1:0] retired_words_t;

  // Data victim selection
  typedef enum logic [1:0] {
    VictimIdle,
    VictimDrain,
    VictimDecide,
    VictimTake
  } victim_state_e;

  typedef struct packed {
    sb_state_e    state;
    erase_count_t erase;
    valid_count_t valid;
    good_t        good;
  } record_t;

  typedef enum logic [3:0] {
    OpSweep,
    OpDecrement,
    OpIncrement,
    OpClose,
    OpGrant,
    OpTake,
    OpEraseCheck,
    OpEraseCompletion,
    OpEraseFinish,
    OpRetire,
    OpTableRead,
    OpTableWrite,
    OpFormat,
    OpTakeMap
  } op_e;

  // The flag is the wear bit of a take, the GC requester of a finish and
  // the erase qualifier of a format.
  typedef struct packed {
    op_e         op;
    superblock_t superblock;
    die_t        die;
    plane_mask_t planes;
    slot_t       slot;
    logic        flag;
    stream_t     stream;
    table_e      table_id;
    logic [2:0]  word;
    logic [31:0] wdata;
  } op_t;

  function automatic good_t count_planes(plane_mask_t planes);
    good_t count;
    count = '0;
    for (int plane = 0; plane < Planes; plane++) begin
      count = count + good_t'(planes[plane]);
    end
    return count;
  endfunction

  function automatic logic [5:0] count_word(logic [31:0] word);
    logic [5:0] count;
    count = '0;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      count = count + 6'(word[bit_index]);
    end
    return count;
  endfunction

endpackage
