// Accumulators of the reduction engine. One 256-bit register is written whole
// by the integer path and one element at a time by the FP path through two
// ports, and it is read at two element indices. An adder result is forwarded
// to the readers in the cycle it arrives, which saves a cycle on every
// dependent add of an ordered sum.
`include "mvu_assert.svh"

module mvu_perm_red_acc
  import mvu_pkg::*;
#(
    parameter int unsigned IndexW = 4
) (
    input logic clk_i,
    // Assertions sample the reset synchronously through disable iff
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input vsew_e width_i,

    // Integer whole-group write
    input logic               whole_valid_i,
    input logic [GROUP_W-1:0] whole_i,

    // Element writes of the FP path, never to the same index
    input logic              result_valid_i,
    input logic [IndexW-1:0] result_index_i,
    input logic [LANE_W-1:0] result_i,
    input logic              move_valid_i,
    input logic [IndexW-1:0] move_index_i,
    input logic [LANE_W-1:0] move_i,

    // Element reads
    input  logic [IndexW-1:0] low_index_i,
    output logic [LANE_W-1:0] low_o,
    input  logic [IndexW-1:0] high_index_i,
    output logic [LANE_W-1:0] high_o,

    output logic [GROUP_W-1:0] acc_o
);

  localparam int unsigned SliceW = 16;
  localparam int unsigned NumSlices = GROUP_W / SliceW;

  logic [GROUP_W-1:0] acc_q;
  logic [GROUP_W-1:0] acc_d;

  // Element write slices and value
  function automatic logic [NumSlices-1:0] slices_of(input logic [IndexW-1:0] index,
                                                     input vsew_e width);
    logic [NumSlices-1:0] hit;
    for (int slice = 0; slice < NumSlices; slice++) begin
      unique case (width)
        SEW_16:  hit[slice] = (IndexW'(slice) == index);
        SEW_32:  hit[slice] = (IndexW'(slice / 2) == index);
        default: hit[slice] = (IndexW'(slice / 4) == index);
      endcase
    end
    return hit;
  endfunction

  function automatic logic [GROUP_W-1:0] spread(input logic [LANE_W-1:0] value, input vsew_e width);
    logic [GROUP_W-1:0] copies;
    for (int slice = 0; slice < NumSlices; slice++) begin
      unique case (width)
        SEW_16:  copies[SliceW*slice+:SliceW] = value[15:0];
        SEW_32:  copies[SliceW*slice+:SliceW] = value[SliceW*(slice%2)+:SliceW];
        default: copies[SliceW*slice+:SliceW] = value[SliceW*(slice%4)+:SliceW];
      endcase
    end
    return copies;
  endfunction

  logic [NumSlices-1:0] result_slices;
  logic [NumSlices-1:0] move_slices;
  logic [  GROUP_W-1:0] result_copies;
  logic [  GROUP_W-1:0] move_copies;

  assign result_slices = result_valid_i ? slices_of(result_index_i, width_i) : '0;
  assign move_slices   = move_valid_i ? slices_of(move_index_i, width_i) : '0;
  assign result_copies = spread(result_i, width_i);
  assign move_copies   = spread(move_i, width_i);

  always_comb begin
    acc_d = acc_q;
    if (whole_valid_i) begin
      acc_d = whole_i;
    end else begin
      for (int slice = 0; slice < NumSlices; slice++) begin
        if (result_slices[slice]) begin
          acc_d[SliceW*slice+:SliceW] = result_copies[SliceW*slice+:SliceW];
        end else if (move_slices[slice]) begin
          acc_d[SliceW*slice+:SliceW] = move_copies[SliceW*slice+:SliceW];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    acc_q <= acc_d;
  end

  assign acc_o = acc_q;

  // Reads with adder forwarding

  logic [LANE_W-1:0] low_stored;
  logic [LANE_W-1:0] high_stored;

  mvu_perm_red_elem #(
      .IndexW(IndexW)
  ) u_low (
      .width_i  (width_i),
      .data_i   (acc_q),
      .index_i  (low_index_i),
      .element_o(low_stored)
  );

  mvu_perm_red_elem #(
      .IndexW(IndexW)
  ) u_high (
      .width_i  (width_i),
      .data_i   (acc_q),
      .index_i  (high_index_i),
      .element_o(high_stored)
  );

  assign low_o  = (result_valid_i && result_index_i == low_index_i) ? result_i : low_stored;
  assign high_o = (result_valid_i && result_index_i == high_index_i) ? result_i : high_stored;

  `MVU_ASSERT(PortsApart, result_valid_i && move_valid_i |-> result_index_i != move_index_i, clk_i,
              rst_ni)
  `MVU_ASSERT(WholeAlone, whole_valid_i |-> !result_valid_i && !move_valid_i, clk_i, rst_ni)

endmodule
