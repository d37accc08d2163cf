// Block manager stage B. It applies one table operation to the record and
// the retired bitmap read in stage A and says what follows from it: the
// record and bitmap writes, a free FIFO push, the grant, victim, erase and
// table outputs, and the count checks.

`include "aqf_assert.svh"

module aqf_blkmgr_update
  import aqf_pkg::*;
  import aqf_blkmgr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [15:0] min_good_i,
    input logic               valid_i,
    // The superblock and stream of an operation are used outside
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t                op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input record_t            record_i,
    input block_mask_t        retired_i,
    input logic               slot_live_i,

    output record_t            record_new_o,
    output logic               record_we_o,
    output block_mask_t        retired_new_o,
    output logic               retired_we_o,
    output logic               free_push_o,
    output logic               grant_load_o,
    output logic               victim_load_o,
    output logic               done_push_o,
    output logic               done_passed_o,
    output logic               refused_o,
    output logic               rsp_load_o,
    output logic        [31:0] rsp_data_o,
    output logic               erase_start_o,
    output logic               erase_start_gc_o,
    output logic               completion_o
);

  record_t            record_new;
  logic               record_we;
  block_mask_t        retired_new;
  logic               retired_we;
  logic               free_push;
  logic               grant_load;
  logic               victim_load;
  logic               done_push;
  logic               done_passed;
  logic               refused;
  logic               rsp_load;
  logic        [31:0] rsp_data;
  logic               erase_start;
  logic               erase_start_gc;
  logic               completion;
  logic               below_zero;
  logic               above_max;

  always_comb begin
    plane_mask_t           die_bits;
    plane_mask_t           newly_retired;
    logic                  enough_good;
    retired_words_t        words_old;
    retired_words_t        words_new;
    logic           [31:0] word_old;
    logic           [31:0] word_new;

    record_new     = record_i;
    record_we      = 1'b0;
    retired_new    = retired_i;
    retired_we     = 1'b0;
    free_push      = 1'b0;
    grant_load     = 1'b0;
    victim_load    = 1'b0;
    done_push      = 1'b0;
    done_passed    = 1'b0;
    refused        = 1'b0;
    rsp_load       = 1'b0;
    rsp_data       = '0;
    erase_start    = 1'b0;
    erase_start_gc = 1'b0;
    completion     = 1'b0;
    below_zero     = 1'b0;
    above_max      = 1'b0;

    die_bits       = retired_i[op_i.die*Planes+:Planes];
    newly_retired  = op_i.planes & ~die_bits;
    enough_good    = (16'(record_i.good) >= min_good_i);
    words_old      = retired_words_t'(retired_i);
    words_new      = words_old;
    word_old       = '0;
    word_new       = '0;
    for (int word = 0; word < RetiredWords; word++) begin
      if (op_i.word == 3'(word)) begin
        word_old = words_old[word*32+:32];
        words_new[word*32+:32] = op_i.wdata;
      end
    end
    words_new = retired_words_t'(block_mask_t'(words_new));
    for (int word = 0; word < RetiredWords; word++) begin
      if (op_i.word == 3'(word)) begin
        word_new = words_new[word*32+:32];
      end
    end

    if (valid_i) begin
      case (op_i.op)
        OpSweep: begin
          record_new = '{
              state: SbRetired,
              erase: '0,
              valid: '0,
              good: good_t'(BlocksPerSuperblock)
          };
          record_we = 1'b1;
          retired_new = '0;
          retired_we = 1'b1;
        end

        OpDecrement: begin
          below_zero = (record_i.valid == '0);
          record_new.valid = below_zero ? '0 : record_i.valid - 1'b1;
          record_we = 1'b1;
        end

        OpIncrement: begin
          above_max = (record_i.valid == valid_count_t'(DataUnitsPerSuperblock));
          record_new.valid = above_max ? record_i.valid : record_i.valid + 1'b1;
          record_we = 1'b1;
        end

        OpClose: begin
          if (record_i.state inside {SbOpen, SbMapOpen}) begin
            record_new.state = (record_i.state == SbMapOpen) ? SbMapClosed : SbClosed;
            record_we = 1'b1;
          end
        end

        OpGrant: begin
          record_new.state = (op_i.stream == StreamMap) ? SbMapOpen : SbOpen;
          record_we = 1'b1;
          grant_load = 1'b1;
        end

        OpTake: begin
          record_new.state = SbVictim;
          record_we = 1'b1;
          victim_load = 1'b1;
        end

        // A map victim is checked against its record, because the map tree
        // may still show a superblock whose update is in the pipeline
        OpTakeMap: begin
          if (record_i.state == SbMapClosed) begin
            record_new.state = SbVictim;
            record_we = 1'b1;
          end
        end

        OpEraseCheck: begin
          if ((record_i.valid == '0) && (record_i.state inside {SbVictim, SbClosed})) begin
            record_new.state = SbErasing;
            record_we = 1'b1;
            erase_start = 1'b1;
            erase_start_gc = 1'b1;
          end else begin
            done_push = 1'b1;
            refused   = 1'b1;
          end
        end

        OpEraseCompletion: begin
          if (slot_live_i) begin
            completion = 1'b1;
            record_new.good = record_i.good - count_planes(newly_retired);
            record_we = 1'b1;
            retired_new[op_i.die*Planes+:Planes] = die_bits | op_i.planes;
            retired_we = 1'b1;
          end
        end

        OpEraseFinish: begin
          if (record_i.erase != '1) begin
            record_new.erase = record_i.erase + 1'b1;
          end
          record_new.state = enough_good ? SbFree : SbRetired;
          record_we = 1'b1;
          free_push = enough_good;
          done_push = op_i.flag;
          done_passed = enough_good;
        end

        OpRetire: begin
          record_new.good = record_i.good - count_planes(newly_retired);
          record_we = 1'b1;
          retired_new[op_i.die*Planes+:Planes] = die_bits | op_i.planes;
          retired_we = 1'b1;
        end

        OpTableRead: begin
          rsp_load = 1'b1;
          case (op_i.table_id)
            TableValid: rsp_data = 32'(record_i.valid);
            TableErase: rsp_data = 32'(record_i.erase);
            TableRetired: rsp_data = word_old;
            default: rsp_data = 32'(record_i.state);
          endcase
        end

        OpTableWrite: begin
          rsp_load = 1'b1;
          case (op_i.table_id)
            TableValid: begin
              rsp_data = 32'(record_i.valid);
              record_new.valid = valid_count_t'(op_i.wdata);
              record_we = 1'b1;
            end
            TableErase: begin
              rsp_data = 32'(record_i.erase);
              record_new.erase = erase_count_t'(op_i.wdata);
              record_we = 1'b1;
            end
            TableRetired: begin
              rsp_data = word_old;
              record_new.good = good_t
                  '(record_i.good + good_t'(count_word(word_old)) - good_t'(count_word(word_new)));
              record_we = 1'b1;
              retired_new = block_mask_t'(words_new);
              retired_we = 1'b1;
            end
            default: rsp_data = 32'(record_i.state);
          endcase
        end

        OpFormat: begin
          record_new.valid = '0;
          record_we = 1'b1;
          if (!enough_good) begin
            record_new.state = SbRetired;
          end else if (op_i.flag) begin
            record_new.state = SbErasing;
            erase_start = 1'b1;
          end else begin
            record_new.state = SbFree;
            free_push = 1'b1;
          end
        end

        default: begin
        end
      endcase
    end
  end

  assign record_new_o = record_new;
  assign record_we_o = record_we;
  assign retired_new_o = retired_new;
  assign retired_we_o = retired_we;
  assign free_push_o = free_push;
  assign grant_load_o = grant_load;
  assign victim_load_o = victim_load;
  assign done_push_o = done_push;
  assign done_passed_o = done_passed;
  assign refused_o = refused;
  assign rsp_load_o = rsp_load;
  assign rsp_data_o = rsp_data;
  assign erase_start_o = erase_start;
  assign erase_start_gc_o = erase_start_gc;
  assign completion_o = completion;

  `AQF_ASSERT(blkmgr_count_below_zero, !below_zero, clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_count_above_max, !above_max, clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_close_open_only,
              !(valid_i && (op_i.op == OpClose)) || (record_i.state inside {SbOpen, SbMapOpen}),
              clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_grant_free_only,
              !(valid_i && (op_i.op == OpGrant)) || (record_i.state == SbFree), clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_cpl_slot_live, !(valid_i && (op_i.op == OpEraseCompletion)) || slot_live_i,
              clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(blkmgr_update_we_known, {record_we, retired_we}, clk_i, rst_ni)

endmodule
