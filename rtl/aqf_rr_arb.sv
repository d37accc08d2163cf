// Round-robin arbiter over valid/ready requesters, one grant a cycle

`include "aqf_assert.svh"

module aqf_rr_arb #(
    parameter  type         T          = logic,
    parameter  int unsigned Inputs     = 2,
    localparam int unsigned IndexWidth = (Inputs > 1) ? $clog2(Inputs) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [    Inputs-1:0] in_valid_i,
    output logic [    Inputs-1:0] in_ready_o,
    input  T                      in_data_i  [Inputs],
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output T                      out_data_o,
    output logic [IndexWidth-1:0] out_index_o
);

  logic [IndexWidth-1:0] last_q;
  logic [IndexWidth-1:0] held_q;
  logic                  hold_q;
  logic [    Inputs-1:0] after_last;
  logic [    Inputs-1:0] pool;
  logic [    Inputs-1:0] first;
  logic [IndexWidth-1:0] search;
  logic [IndexWidth-1:0] pick;
  logic                  found;

  // Pick the first valid after the last grant
  // Requesters above the last grant go first, and the others only when none
  // of those is valid. The lowest bit is isolated with an add and encoded
  // with an OR tree to keep the pick at log depth for 64 requesters.
  always_comb begin
    for (int unsigned i = 0; i < Inputs; i++) begin
      after_last[i] = (IndexWidth'(i) > last_q);
    end
  end

  assign pool  = ((in_valid_i & after_last) != '0) ? (in_valid_i & after_last) : in_valid_i;
  assign first = pool & (~pool + Inputs'(1));
  assign found = (in_valid_i != '0);

  always_comb begin
    search = '0;
    for (int unsigned i = 0; i < Inputs; i++) begin
      if (first[i]) begin
        search = search | IndexWidth'(i);
      end
    end
  end

  // An offer not yet taken keeps its requester, so the output stays stable
  assign pick = hold_q ? held_q : search;

  assign out_valid_o = hold_q || found;
  assign out_data_o = in_data_i[pick];
  assign out_index_o = pick;

  always_comb begin
    in_ready_o = '0;
    in_ready_o[pick] = out_valid_o && out_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= IndexWidth'(Inputs - 1);
      held_q <= '0;
      hold_q <= 1'b0;
    end else begin
      if (found && out_ready_i) begin
        last_q <= pick;
      end
      hold_q <= out_valid_o && !out_ready_i;
      held_q <= pick;
    end
  end

  `AQF_ASSERT(rr_arb_onehot_grant, $onehot0(in_ready_o), clk_i, rst_ni)
  `AQF_ASSERT(rr_arb_held_valid, !hold_q || in_valid_i[held_q], clk_i, rst_ni)

endmodule
