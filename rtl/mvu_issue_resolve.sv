// Second decode stage, group masks and FP scalar unboxing
`include "mvu_assert.svh"

module mvu_issue_resolve
  import mvu_pkg::*;
  import mvu_issue_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input dec_t dec_i,
    output staged_t staged_o
);

  localparam logic [15:0] CanonicalNanH = 16'h7e00;
  localparam logic [31:0] CanonicalNanS = 32'h7fc0_0000;

  function automatic logic [NUM_GROUPS-1:0] range_groups(input reg_range_t range);
    logic [ NUM_VREGS-1:0] regs;
    logic [NUM_GROUPS-1:0] groups;
    if (!range.valid) return '0;
    if (range.count >= RANGE_COUNT_W'(NUM_VREGS)) begin
      regs = '1;
    end else begin
      regs = (NUM_VREGS'(1) << range.count) - NUM_VREGS'(1);
    end
    regs = regs << range.base;
    for (int vreg = 0; vreg < NUM_VREGS; vreg++) begin
      groups[GROUPS_PER_REG*vreg]   = regs[vreg];
      groups[GROUPS_PER_REG*vreg+1] = regs[vreg] && !range.half;
    end
    return groups;
  endfunction

  logic [NUM_GROUPS-1:0] read_groups;
  logic read_hold;
  logic [XLEN-1:0] fp_scalar;
  logic reads_element_zero;
  logic no_body;

  // Two sources that share a group but cover different registers (a .w source
  // against a narrow one, or v0 as data and as mask) read it in different
  // steps. The earlier last read would release it for WAR while the later
  // source still needs it, so such a slot keeps its reads until completion.
  always_comb begin
    read_groups = '0;
    read_hold = 1'b0;
    for (int index = 0; index < NUM_READ_RANGES; index++) begin
      read_groups |= range_groups(dec_i.reads[index]);
      for (int other = index + 1; other < NUM_READ_RANGES; other++) begin
        if (dec_i.reads[index] != dec_i.reads[other] &&
            (range_groups(dec_i.reads[index]) & range_groups(dec_i.reads[other])) != '0) begin
          read_hold = 1'b1;
        end
      end
    end
  end

  // An instruction with no active element holds no group, so younger readers
  // and writers of its registers need not wait for its in-order completion.
  // vmv.x.s and vfmv.f.s read element 0 whatever vl and vstart are.
  assign reads_element_zero = dec_i.uop.unit == UNIT_PERM &&
      perm_op_e'(dec_i.uop.op) inside {PERM_MV_X_S, PERM_FMV_F_S};
  assign no_body = VL_W'(dec_i.uop.vstart) >= dec_i.uop.vl && !reads_element_zero;

  // Unbox FP16 and FP32 scalars
  always_comb begin
    unique case (dec_i.uop.sew)
      SEW_16:
      fp_scalar = XLEN'((&dec_i.uop.scalar[XLEN-1:16]) ? dec_i.uop.scalar[15:0] : CanonicalNanH);
      SEW_32:
      fp_scalar = XLEN'((&dec_i.uop.scalar[XLEN-1:32]) ? dec_i.uop.scalar[31:0] : CanonicalNanS);
      default: fp_scalar = dec_i.uop.scalar;
    endcase
  end

  always_comb begin
    staged_o.tag = dec_i.tag;
    staged_o.kind = dec_i.kind;
    staged_o.mem_opcode = dec_i.mem_opcode;
    staged_o.ff = dec_i.ff;
    staged_o.insn = dec_i.insn;
    staged_o.uop = dec_i.uop;
    staged_o.uop.rd_groups = no_body ? '0 : read_groups;
    staged_o.uop.rd_hold = read_hold;
    staged_o.uop.wr_groups = no_body ? '0 : range_groups(dec_i.writes);
    if (dec_i.fp_scalar) staged_o.uop.scalar = fp_scalar;
    staged_o.result = dec_i.result;
    staged_o.csr_after = dec_i.csr_after;
    staged_o.vxsat_we = dec_i.vxsat_we;
    staged_o.vxsat_value = dec_i.vxsat_value;
  end

  `MVU_ASSERT(
      LocalEntriesTouchNoGroups,
      valid_i && dec_i.kind != KIND_VECTOR |-> staged_o.uop.rd_groups == '0 && staged_o.uop.wr_groups == '0,
      clk_i, rst_ni)

endmodule
