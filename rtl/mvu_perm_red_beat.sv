// Reduction beat with inactive integer elements set to the identity
`include "mvu_assert.svh"

module mvu_perm_red_beat
  import mvu_pkg::*;
#(
    parameter int unsigned StepW = 5
) (
    input  perm_op_e                   op_i,
    input  vsew_e                      width_i,
    input  logic                       fp_i,
    input  logic                       vm_i,
    input  logic     [       VL_W-1:0] vl_i,
    input  logic     [      StepW-1:0] step_i,
    input  logic     [MASK_STEP_W-1:0] mask_i,
    input  logic     [    GROUP_W-1:0] data_i,
    output logic     [MASK_STEP_W-1:0] active_o,
    output logic     [    GROUP_W-1:0] data_o
);

  localparam int unsigned ElemLogMax = $clog2(MAX_GROUP_ELEMS);
  localparam int unsigned ElemCountW = ElemLogMax + 1;

  function automatic logic [7:0] identity_byte(input perm_op_e op, input logic top);
    unique case (op)
      PERM_REDAND, PERM_REDMINU: return 8'hff;
      PERM_REDMIN: return top ? 8'h7f : 8'hff;
      PERM_REDMAX: return top ? 8'h80 : 8'h00;
      default: return 8'h00;
    endcase
  endfunction

  always_comb begin
    logic [  ELEM_IDX_W:0] step_base;
    logic [ElemCountW-1:0] per_step;
    logic [ElemCountW-1:0] upper;

    per_step  = ElemCountW'(MAX_GROUP_ELEMS >> width_i);
    step_base = (ELEM_IDX_W + 1)'(step_i) << (3'(ElemLogMax) - 3'(width_i));
    if ((ELEM_IDX_W + 1)'(vl_i) <= step_base) begin
      upper = '0;
    end else if ((ELEM_IDX_W + 1)'(vl_i) - step_base >= (ELEM_IDX_W + 1)'(per_step)) begin
      upper = per_step;
    end else begin
      upper = ElemCountW'((ELEM_IDX_W + 1)'(vl_i) - step_base);
    end

    for (int elem = 0; elem < MASK_STEP_W; elem++) begin
      active_o[elem] = (ElemCountW'(elem) < upper) && (vm_i || mask_i[elem]);
    end

    for (int byte_index = 0; byte_index < GROUP_BYTES; byte_index++) begin
      logic top;
      logic byte_active;
      top = ((byte_index + 1) & ((1 << width_i) - 1)) == 0;
      unique case (width_i)
        SEW_8:   byte_active = active_o[byte_index];
        SEW_16:  byte_active = active_o[byte_index/2];
        SEW_32:  byte_active = active_o[byte_index/4];
        default: byte_active = active_o[byte_index/8];
      endcase
      if (!fp_i && !byte_active) begin
        data_o[8*byte_index+:8] = identity_byte(op_i, top);
      end else begin
        data_o[8*byte_index+:8] = data_i[8*byte_index+:8];
      end
    end
  end

endmodule
