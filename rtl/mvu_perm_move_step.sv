// Front of the move engine, which decodes each instruction into a ring entry
// and walks it with one operand request per step. Slide-downs and gathers
// start with priming or buffer-fill steps, then every instruction takes one
// step per destination group. The ring keeps an entry until its last write
// leaves, so the datapaths look up their fields by the entry number in ctx.
`include "mvu_assert.svh"

module mvu_perm_move_step
  import mvu_pkg::*;
  import mvu_perm_move_pkg::*;
(
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  input  logic  disp_valid_i,
  output logic  disp_ready_o,
  input  disp_t disp_i,

  output logic    rq_valid_o,
  input  logic    rq_ready_i,
  output op_req_t rq_o,

  output move_entry_t ring_o        [MOVE_ENTRIES],
  output logic        head_ptr_o,
  output logic        ring_empty_o,
  input  logic        backend_idle_i,
  input  logic        write_retire_i,
  output logic        retire_o
);

  // Dispatch decode

  uop_t        disp_uop;
  move_entry_t disp_entry;
  logic        disp_fire;

  assign disp_uop = disp_i.uop;

  always_comb begin
    perm_op_e op;
    logic [VL_W:0] reg_bytes;
    logic [VL_W+3:0] vl_bytes;
    logic [VL_W+3:0] offset_bytes;
    logic [VL_W+3:0] index_bytes;
    logic [VL_W-1:0] offset;
    logic offset_high;
    logic slide_down;

    op = perm_op_e'(disp_uop.op);
    disp_entry = '0;
    disp_entry.sew = disp_uop.sew;
    disp_entry.vm = disp_uop.vm;
    disp_entry.vl = disp_uop.vl;
    disp_entry.vd = disp_uop.vd;
    disp_entry.vs1 = disp_uop.vs1;
    disp_entry.vs2 = disp_uop.vs2;
    disp_entry.scalar = disp_uop.scalar;
    disp_entry.slot = disp_i.slot;

    unique case (disp_uop.lmul)
      LMUL_F8: reg_bytes = (VL_W + 1)'(VLENB / 8);
      LMUL_F4: reg_bytes = (VL_W + 1)'(VLENB / 4);
      LMUL_F2: reg_bytes = (VL_W + 1)'(VLENB / 2);
      LMUL_2:  reg_bytes = (VL_W + 1)'(VLENB * 2);
      LMUL_4:  reg_bytes = (VL_W + 1)'(VLENB * 4);
      LMUL_8:  reg_bytes = (VL_W + 1)'(VLENB * 8);
      default: reg_bytes = (VL_W + 1)'(VLENB);
    endcase
    disp_entry.vlmax = VL_W'(reg_bytes >> disp_uop.sew);
    disp_entry.src_bytes = (reg_bytes < (VL_W + 1)'(GROUP_BYTES)) ?
        (MOVE_BYTE_W + 1)'(reg_bytes) : (MOVE_BYTE_W + 1)'(GROUP_BYTES);
    disp_entry.src_groups = (reg_bytes <= (VL_W + 1)'(GROUP_BYTES)) ? MOVE_COUNT_W'(1) :
        MOVE_COUNT_W'(reg_bytes >> MOVE_BYTE_W);

    vl_bytes = (VL_W + 4)'(disp_uop.vl) << disp_uop.sew;
    disp_entry.last_dst = MOVE_STEP_W'((vl_bytes - 1'b1) >> MOVE_BYTE_W);

    slide_down = op inside {PERM_SLIDEDOWN, PERM_SLIDE1DOWN, PERM_FSLIDE1DOWN};
    disp_entry.insert = op inside {PERM_SLIDE1UP, PERM_SLIDE1DOWN, PERM_FSLIDE1UP,
        PERM_FSLIDE1DOWN};

    // vl and VLMAX are at most 512, so a scalar with any bit set from bit 10
    // up is past both and only the low bits need a compare
    offset_high = !disp_entry.insert && (disp_uop.scalar[XLEN-1:VL_W] != '0);
    offset = disp_entry.insert ? VL_W'(1) : disp_uop.scalar[VL_W-1:0];
    offset_bytes = (VL_W + 4)'(offset) << disp_uop.sew;
    index_bytes = (VL_W + 4)'(disp_uop.scalar[VL_W-1:0]) << disp_uop.sew;
    disp_entry.insert_at = slide_down ? disp_uop.vl - 1'b1 : '0;
    disp_entry.empty = (disp_uop.vl == '0);

    unique case (op)
      PERM_SLIDEUP, PERM_SLIDE1UP, PERM_FSLIDE1UP: begin
        // Rotate left by the byte shift, low bytes from the previous group
        disp_entry.kind = MOVE_UP;
        disp_entry.lower = disp_entry.insert ? '0 : offset;
        disp_entry.rotate = MOVE_BYTE_W'(-offset_bytes[MOVE_BYTE_W-1:0]);
        disp_entry.held_bytes = (MOVE_BYTE_W + 1)'(offset_bytes[MOVE_BYTE_W-1:0]);
        disp_entry.src_skip = MOVE_COUNT_W'(offset_bytes >> MOVE_BYTE_W);
        disp_entry.first_dst = MOVE_STEP_W'(offset_bytes >> MOVE_BYTE_W);
        if (!disp_entry.insert && (offset_high || offset >= disp_uop.vl)) disp_entry.empty = 1'b1;
      end
      PERM_SLIDEDOWN, PERM_SLIDE1DOWN, PERM_FSLIDE1DOWN: begin
        disp_entry.kind = MOVE_DOWN;
        disp_entry.held_bytes = (MOVE_BYTE_W + 1)'(GROUP_BYTES);
        if (offset_high || offset >= disp_entry.vlmax) begin
          disp_entry.src_skip = MOVE_COUNT_W'(MOVE_ROWS);
        end else begin
          disp_entry.rotate = offset_bytes[MOVE_BYTE_W-1:0];
          disp_entry.held_bytes = (MOVE_BYTE_W + 1)'(GROUP_BYTES) -
              (MOVE_BYTE_W + 1)'(offset_bytes[MOVE_BYTE_W-1:0]);
          disp_entry.src_skip = MOVE_COUNT_W'(offset_bytes >> MOVE_BYTE_W);
          disp_entry.pre_steps = MOVE_COUNT_W'(1);
        end
      end
      PERM_RGATHER, PERM_RGATHEREI16: begin
        disp_entry.kind = MOVE_GATHER;
        disp_entry.index16 = (op == PERM_RGATHEREI16);
        disp_entry.index_scalar = (disp_uop.src_a != SRC_VEC) && (op == PERM_RGATHER);
        disp_entry.index_high = offset_high || (disp_uop.scalar[VL_W-1:0] >= disp_entry.vlmax);
        if (!disp_entry.index_scalar) begin
          disp_entry.pre_steps = disp_entry.src_groups;
        end else if (!disp_entry.index_high) begin
          disp_entry.pre_steps = MOVE_COUNT_W'(1);
          disp_entry.fill_base = MOVE_STEP_W'(index_bytes >> MOVE_BYTE_W);
        end
      end
      default: disp_entry.kind = MOVE_COMPRESS;
    endcase
  end

  // Instruction ring, completed in order

  move_entry_t       ring_q       [MOVE_ENTRIES];
  logic              alloc_ptr_q;
  logic              step_ptr_q;
  logic              head_ptr_q;
  logic        [1:0] ring_count_q;
  logic        [1:0] step_count_q;
  logic              step_done;
  logic              empty_retire;

  assign disp_ready_o = (ring_count_q != 2'(MOVE_ENTRIES));
  assign disp_fire = disp_valid_i && disp_ready_o;

  always_ff @(posedge clk_i) begin
    if (disp_fire) begin
      ring_q[alloc_ptr_q] <= disp_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q  <= 1'b0;
      step_ptr_q   <= 1'b0;
      head_ptr_q   <= 1'b0;
      ring_count_q <= '0;
      step_count_q <= '0;
    end else begin
      if (disp_fire) alloc_ptr_q <= !alloc_ptr_q;
      if (step_done) step_ptr_q <= !step_ptr_q;
      if (retire_o) head_ptr_q <= !head_ptr_q;
      ring_count_q <= ring_count_q + 2'(disp_fire) - 2'(retire_o);
      step_count_q <= step_count_q + 2'(disp_fire) - 2'(step_done);
    end
  end

  assign ring_o = ring_q;
  assign head_ptr_o = head_ptr_q;
  assign ring_empty_o = (ring_count_q == '0);
  assign retire_o = write_retire_i || empty_retire;

  // Stepper and request register

  move_entry_t                    head;
  logic                           head_fresh_q;
  logic        [MOVE_COUNT_W-1:0] pre_left_q;
  logic        [ MOVE_STEP_W-1:0] dst_q;
  logic                           rq_valid_q;
  op_req_t                        rq_q;
  op_req_t                        rq_d;
  logic                           rq_load;
  logic                           step_issue;
  logic                           step_final;
  logic        [MOVE_COUNT_W-1:0] pre_left;
  logic        [ MOVE_STEP_W-1:0] dst;

  always_comb begin
    logic pre;
    logic [MOVE_STEP_W-1:0] fill_row;
    logic [GROUP_IDX_W-1:0] vs1_base;
    logic [GROUP_IDX_W-1:0] vs2_base;
    logic [ELEM_IDX_W:0] elem_base;
    logic [7:0] next_base;
    logic [MOVE_COUNT_W:0] down_group;

    head = ring_q[step_ptr_q];
    pre_left = head_fresh_q ? head.pre_steps : pre_left_q;
    dst = head_fresh_q ? head.first_dst : dst_q;
    pre = (pre_left != '0);
    step_final = !pre && (dst == head.last_dst);
    fill_row = head.fill_base + MOVE_STEP_W'(head.pre_steps - pre_left);

    rq_load = !rq_valid_q || rq_ready_i;
    step_issue = (step_count_q != '0) && !head.empty && rq_load;
    empty_retire = (step_count_q != '0) && head.empty && backend_idle_i && !rq_valid_q;
    step_done = (step_issue && step_final) || empty_retire;

    vs1_base = {head.vs1, 1'b0};
    vs2_base = {head.vs2, 1'b0};
    elem_base = (ELEM_IDX_W + 1)'(dst) << elem_log(head.sew);
    next_base = elem_base[7:0] + (8'd1 << elem_log(head.sew));
    down_group = (MOVE_COUNT_W + 1)'(head.src_skip) + (MOVE_COUNT_W + 1)'(dst) + 1'b1;

    rq_d = '0;
    rq_d.slot = head.slot;
    rq_d.ctx[CTX_ENTRY] = step_ptr_q;
    rq_d.ctx[CTX_PRE] = pre;
    rq_d.ctx[CTX_FINAL] = step_final;
    rq_d.ctx[CTX_FRESH] = head_fresh_q;
    rq_d.ctx[CTX_KIND+:2] = head.kind;
    rq_d.ctx[CTX_STEP+:MOVE_STEP_W] = pre ? fill_row : dst;

    if (pre) begin
      // Slide-down priming or gather buffer fill
      rq_d.ctx[CTX_SOURCE] = 1'b1;
      if (head.kind == MOVE_DOWN) begin
        rq_d.b = source(vs2_base + GROUP_IDX_W'(head.src_skip), head.sew, 1'b1);
        // A masked slide keeps v0 for the mask of its later steps
        rq_d.b.last = head.vm || rq_d.b.group >= GROUP_IDX_W'(GROUPS_PER_REG);
      end else begin
        rq_d.b = source(vs2_base + GROUP_IDX_W'(fill_row), head.sew, 1'b0);
      end
    end else begin
      rq_d.dst_valid = 1'b1;
      rq_d.dst_group = {head.vd, 1'b0} + GROUP_IDX_W'(dst);
      if (head.kind != MOVE_COMPRESS && !head.vm) begin
        rq_d.mask_valid = 1'b1;
        rq_d.mask_base  = ELEM_IDX_W'(elem_base);
        rq_d.mask_last  = step_final || (next_base == 8'd0);
      end

      unique case (head.kind)
        MOVE_UP: begin
          rq_d.ctx[CTX_SOURCE] = 1'b1;
          rq_d.b =
              source(vs2_base + GROUP_IDX_W'(dst) - GROUP_IDX_W'(head.src_skip), head.sew, 1'b1);
        end
        MOVE_DOWN: begin
          if (down_group < (MOVE_COUNT_W + 1)'(head.src_groups)) begin
            rq_d.ctx[CTX_SOURCE] = 1'b1;
            rq_d.b = source(vs2_base + GROUP_IDX_W'(down_group), head.sew, 1'b1);
          end
        end
        MOVE_GATHER: begin
          // At SEW 8 vrgatherei16 needs two index groups per destination group
          if (!head.index_scalar) begin
            if (!head.index16) begin
              rq_d.a = source(vs1_base + GROUP_IDX_W'(dst), head.sew, 1'b0);
            end else begin
              unique case (head.sew)
                SEW_8: begin
                  rq_d.a = source(vs1_base + GROUP_IDX_W'({dst, 1'b0}), SEW_16, 1'b0);
                  if ((VL_W + 1)'(elem_base) + (VL_W + 1)'(GROUP_BYTES / 2) <
                      (VL_W + 1)'(head.vl)) begin
                    rq_d.ctx[CTX_EXTRA] = 1'b1;
                    rq_d.b = source(vs1_base + GROUP_IDX_W'({dst, 1'b1}), SEW_16, 1'b0);
                  end
                end
                SEW_16:  rq_d.a = source(vs1_base + GROUP_IDX_W'(dst), SEW_16, 1'b0);
                SEW_32:  rq_d.a = source(vs1_base + GROUP_IDX_W'(dst >> 1), SEW_16, 1'b0);
                default: rq_d.a = source(vs1_base + GROUP_IDX_W'(dst >> 2), SEW_16, 1'b0);
              endcase
            end
          end
        end
        default: begin
          // Read the vs1 mask group with every step, which is cheaper than
          // keeping a copy
          rq_d.ctx[CTX_SOURCE] = 1'b1;
          rq_d.b = source(vs2_base + GROUP_IDX_W'(dst), head.sew, 1'b0);
          rq_d.a = source(vs1_base + GROUP_IDX_W'(elem_base >> 8), SEW_8, 1'b0);
        end
      endcase
    end

    rq_d = hold_mask_groups(rq_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_fresh_q <= 1'b1;
      pre_left_q <= '0;
      dst_q <= '0;
      rq_valid_q <= 1'b0;
    end else begin
      if (step_done) begin
        head_fresh_q <= 1'b1;
      end else if (step_issue) begin
        head_fresh_q <= 1'b0;
        if (pre_left != '0) begin
          pre_left_q <= pre_left - 1'b1;
          dst_q <= dst;
        end else begin
          pre_left_q <= '0;
          dst_q <= dst + 1'b1;
        end
      end
      if (rq_load) begin
        rq_valid_q <= step_issue;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_issue) begin
      rq_q <= rq_d;
    end
  end

  assign rq_valid_o = rq_valid_q;
  assign rq_o = rq_q;

  // Unused decode fields
  logic unused_fields;
  assign unused_fields = ^{disp_uop.unit, disp_uop.eew_d, disp_uop.eew_a, disp_uop.eew_b,
                           disp_uop.mask_dst, disp_uop.vstart, disp_uop.vta, disp_uop.vma,
                           disp_uop.rs2, disp_uop.frm, disp_uop.vxrm, disp_uop.mem,
                           disp_uop.rd_groups, disp_uop.rd_hold, disp_uop.wr_groups, head};

  `MVU_ASSERT_INIT(CtxFits, CTX_USED <= CTX_W)
  `MVU_ASSERT(
      DispIsMove,
      disp_valid_i |-> disp_uop.unit == UNIT_PERM && disp_uop.op >= OP_W'(PERM_SLIDEUP) && disp_uop.op <= OP_W'(PERM_COMPRESS),
      clk_i, rst_ni)
  `MVU_ASSERT(DispNoVstart, disp_valid_i |-> disp_uop.vstart == '0, clk_i, rst_ni)
  `MVU_ASSERT(DispCompressUnmasked,
              disp_valid_i && disp_uop.op == OP_W'(PERM_COMPRESS) |-> disp_uop.vm, clk_i, rst_ni)
  `MVU_ASSERT(DispStepsFit,
              disp_valid_i && !disp_entry.empty |-> disp_entry.first_dst <= disp_entry.last_dst,
              clk_i, rst_ni)
  `MVU_ASSERT_STABLE(RqStable, rq_valid_o, rq_ready_i, rq_o, clk_i, rst_ni)
  `MVU_ASSERT(RingNotOver, ring_count_q <= 2'(MOVE_ENTRIES) && step_count_q <= ring_count_q, clk_i,
              rst_ni)

endmodule
