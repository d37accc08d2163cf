// Write side of the intake. Write handles are paired with their commands in
// acceptance order and kept in four one-port handle banks, one word per
// {tag, unit index}, with the unit index picking the bank. Queued writes are
// split into units, each read back with its handle and sequence number. A
// handle is held off for a cycle when its bank is being read.

`include "aqf_assert.svh"

module aqf_intake_write
  import aqf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic alive_i,
    input length_t cold_length_i,

    // Accepted write at insertion, with its sequence base
    input logic    ins_write_i,
    input tag_t    ins_tag_i,
    input length_t ins_length_i,
    input seq_t    ins_seq_i,

    // Write handles
    input  logic    whandle_valid_i,
    output logic    whandle_ready_o,
    input  handle_t whandle_i,
    output logic    handles_valid_o,
    output tag_t    handles_tag_o,

    // Head of the write queue
    input  logic    cmd_valid_i,
    output logic    cmd_pop_o,
    input  tag_t    cmd_tag_i,
    input  lpn_t    cmd_first_i,
    input  length_t cmd_length_i,

    // Write units
    output logic       wr_unit_valid_o,
    input  logic       wr_unit_ready_i,
    output host_unit_t wr_unit_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned Banks = 4;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned RowWidth = TagWidth + UnitIndexWidth - BankWidth;
  // fakeram7_2048x39, of which 16 bits are used
  localparam int unsigned BankMacro = 0;
  localparam int unsigned MacroWidth = aqf_ram_macro_pkg::width_1p(BankMacro);

  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [RowWidth-1:0] row_t;

  typedef struct packed {
    tag_t    tag;
    length_t length;
  } pairing_t;

  // Handle pairing
  logic                            pair_valid;
  logic                            pair_ready;
  logic                            pair_pop;
  pairing_t                        pair_head;
  logic                            pair_take;
  logic                            head_valid_q;
  pairing_t                        head_q;
  unit_index_t                     pair_index_q;
  logic                            pair_last;
  logic                            handle_accept;
  bank_t                           write_bank;
  row_t                            write_row;

  // Handle banks
  logic        [        Banks-1:0] bank_ce_q;
  logic        [        Banks-1:0] bank_we_q;
  row_t                            bank_addr_q     [Banks];
  handle_t                         bank_data_q     [Banks];
  logic        [   MacroWidth-1:0] bank_rdata      [Banks];
  logic                            bank_clash;
  logic                            handle_waited_q;
  logic                            read_yield;

  // Unit issue
  logic                            issue;
  unit_index_t                     index_q;
  logic                            first_q;
  length_t                         left_q;
  lpn_t                            lpn_q;
  lpn_t                            lpn;
  lpn_t                            lpn_next;
  logic                            last_unit;
  bank_t                           read_bank;
  row_t                            read_row;

  // Bank access and read-out stages
  logic                            access_valid_q;
  host_unit_t                      access_unit_q;
  bank_t                           access_bank_q;
  logic                            out_valid_q;
  host_unit_t                      out_unit_q;
  bank_t                           out_bank_q;
  seq_t                            seq_read;
  host_unit_t                      unit;
  logic        [OutCountWidth-1:0] out_count;
  logic                            out_ready;

  // Pairing queue, in acceptance order
  aqf_intake_pairing u_pairing (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (ins_write_i),
      .in_ready_o  (pair_ready),
      .in_tag_i    (ins_tag_i),
      .in_length_i (ins_length_i),
      .out_valid_o (pair_valid),
      .out_ready_i (pair_take),
      .out_tag_o   (pair_head.tag),
      .out_length_o(pair_head.length)
  );

  // The head of the pairing queue is held in a register, so the decision to
  // pop does not wait for the read mux of the prefetch queue.
  assign pair_take = pair_valid && (!head_valid_q || pair_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
    end else if (pair_take) begin
      head_valid_q <= 1'b1;
      head_q       <= pair_head;
    end else if (pair_pop) begin
      head_valid_q <= 1'b0;
    end
  end

  // A unit read has the bank, so the handle waits a cycle. In the next
  // cycle the read yields that bank to the handle, because a stream of
  // one-unit writes would read bank 0 in every cycle.
  assign write_bank      = pair_index_q[BankWidth-1:0];
  assign write_row       = {head_q.tag, pair_index_q[UnitIndexWidth-1:BankWidth]};
  assign read_yield      = handle_waited_q && (read_bank == write_bank);
  assign bank_clash      = issue && (read_bank == write_bank);
  assign whandle_ready_o = alive_i && head_valid_q && !bank_clash;
  assign handle_accept   = whandle_valid_i && whandle_ready_o;
  assign pair_last       = (length_t'(pair_index_q) == head_q.length - 1'b1);
  assign pair_pop        = handle_accept && pair_last;
  assign handles_valid_o = pair_pop;
  assign handles_tag_o   = head_q.tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_index_q    <= '0;
      handle_waited_q <= 1'b0;
    end else begin
      handle_waited_q <= whandle_valid_i && alive_i && head_valid_q && bank_clash;
      if (handle_accept) begin
        pair_index_q <= pair_last ? '0 : pair_index_q + 1'b1;
      end
    end
  end

  // Unit issue
  // A unit is issued only while the output queue has room for every unit in
  // the two read stages. The first unit of a command and the units left are
  // kept in registers, and both next LPNs are formed before the select, to
  // keep the queue head and the unit index off the LPN and pop paths.
  assign lpn = first_q ? cmd_first_i : lpn_q;
  assign lpn_next = first_q ? (cmd_first_i + 1'b1) : (lpn_q + 1'b1);
  assign last_unit = first_q ? (cmd_length_i == length_t'(1)) : (left_q == length_t'(1));
  assign issue = cmd_valid_i && !read_yield &&
      ((out_count + OutCountWidth'(access_valid_q) + OutCountWidth'(out_valid_q)) <
       OutCountWidth'(OutDepth));
  assign cmd_pop_o = issue && last_unit;
  assign read_bank = index_q[BankWidth-1:0];
  assign read_row = {cmd_tag_i, index_q[UnitIndexWidth-1:BankWidth]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      first_q <= 1'b1;
      left_q  <= '0;
      lpn_q   <= '0;
    end else if (issue) begin
      index_q <= last_unit ? '0 : index_q + 1'b1;
      first_q <= last_unit;
      left_q  <= (first_q ? cmd_length_i : left_q) - 1'b1;
      lpn_q   <= lpn_next;
    end
  end

  // Handle banks
  // Every bank has its own registered enable, address and data, so each of
  // these nets drives one macro.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_ce_q <= '0;
      bank_we_q <= '0;
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        bank_ce_q[b] <= (issue && (read_bank == bank_t'(b))) ||
            (handle_accept && (write_bank == bank_t'(b)));
        bank_we_q[b] <= handle_accept && (write_bank == bank_t'(b));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < Banks; b++) begin
      if (handle_accept && (write_bank == bank_t'(b))) begin
        bank_addr_q[b] <= write_row;
        bank_data_q[b] <= whandle_i;
      end else if (issue && (read_bank == bank_t'(b))) begin
        bank_addr_q[b] <= read_row;
      end
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    aqf_ram_macro #(
        .Kind(BankMacro)
    ) u_macro (
        .clk_i  (clk_i),
        .ce_i   (bank_ce_q[b]),
        .we_i   (bank_we_q[b]),
        .addr_i (bank_addr_q[b]),
        .wdata_i(MacroWidth'(bank_data_q[b])),
        .rdata_o(bank_rdata[b])
    );
  end

  // Sequence numbers, read at the issue so that the data meets the unit in
  // the output stage
  aqf_ram_2p_reg #(
      .Depth(Tags),
      .Width(SeqWidth)
  ) u_seq_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ins_write_i),
      .wr_addr_i(ins_tag_i),
      .wr_data_i(ins_seq_i),
      .rd_en_i  (issue),
      .rd_addr_i(cmd_tag_i),
      .rd_data_o(seq_read)
  );

  // Read stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_valid_q <= 1'b0;
      out_valid_q    <= 1'b0;
    end else begin
      access_valid_q <= issue;
      out_valid_q    <= access_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      access_bank_q <= read_bank;
      access_unit_q <= '{
          lpn: lpn,
          seq: '0,
          handle: '0,
          tag: cmd_tag_i,
          index: index_q,
          cold: (cmd_length_i >= cold_length_i)
      };
    end
    if (access_valid_q) begin
      out_bank_q <= access_bank_q;
      out_unit_q <= access_unit_q;
    end
  end

  always_comb begin
    unit        = out_unit_q;
    unit.seq    = seq_read + SeqWidth'(out_unit_q.index);
    unit.handle = handle_t'(bank_rdata[out_bank_q]);
  end

  aqf_fifo #(
      .T    (host_unit_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_valid_q),
      .in_ready_o (out_ready),
      .in_data_i  (unit),
      .out_valid_o(wr_unit_valid_o),
      .out_ready_i(wr_unit_ready_i),
      .out_data_o (wr_unit_o),
      .count_o    (out_count)
  );

  `AQF_ASSERT_NEVER_FULL_PUSH(write_out_full, out_valid_q, !out_ready, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(write_pairing_full, ins_write_i, !pair_ready, clk_i, rst_ni)
  // The read at the issue misses a sequence number written in the same
  // cycle, so a command never issues in the cycle of its insert.
  `AQF_ASSERT(write_seq_before_issue, !(issue && ins_write_i && (ins_tag_i == cmd_tag_i)), clk_i,
              rst_ni)
  `AQF_ASSERT(write_bank_one_access, !(issue && handle_accept && (read_bank == write_bank)), clk_i,
              rst_ni)
  `AQF_ASSERT(write_handle_waits_once, !handle_waited_q || !whandle_valid_i || whandle_ready_o,
              clk_i, rst_ni)
  `AQF_ASSERT(write_handle_known, !handle_accept || !$isunknown(whandle_i), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(write_bank_ce_known, bank_ce_q, clk_i, rst_ni)
  `AQF_ASSERT_INIT(write_bank_macro, (aqf_ram_macro_pkg::depth_1p(BankMacro
                   ) == (1 << RowWidth)) && (MacroWidth >= HandleWidth))

endmodule
