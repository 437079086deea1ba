// Zero-extended element of a group at 16, 32 or 64 bits
`include "mvu_assert.svh"

module mvu_perm_red_elem
  import mvu_pkg::*;
#(
    parameter int unsigned IndexW = 4
) (
    input  vsew_e               width_i,
    input  logic  [GROUP_W-1:0] data_i,
    input  logic  [ IndexW-1:0] index_i,
    output logic  [ LANE_W-1:0] element_o
);

  localparam int unsigned SliceW = 16;
  localparam int unsigned NumSlices = GROUP_W / SliceW;
  localparam int unsigned SliceIdxW = $clog2(NumSlices);

  // Slice k of the element only comes from a slice whose low bits are k,
  // which keeps each part a small mux.
  logic [SliceIdxW-1:0] first;
  logic [   SliceW-1:0] part  [4];

  always_comb begin
    unique case (width_i)
      SEW_16:  first = SliceIdxW'(index_i);
      SEW_32:  first = SliceIdxW'({index_i, 1'b0});
      default: first = SliceIdxW'({index_i, 2'b00});
    endcase
    part[0] = data_i[SliceW*first+:SliceW];
    part[1] = data_i[SliceW*{first[SliceIdxW-1:1], 1'b1}+:SliceW];
    part[2] = data_i[SliceW*{first[SliceIdxW-1:2], 2'b10}+:SliceW];
    part[3] = data_i[SliceW*{first[SliceIdxW-1:2], 2'b11}+:SliceW];
    unique case (width_i)
      SEW_16:  element_o = LANE_W'(part[0]);
      SEW_32:  element_o = LANE_W'({part[1], part[0]});
      default: element_o = {part[3], part[2], part[1], part[0]};
    endcase
  end

endmodule
