// Data-move engine of the permutation unit: slides, gathers and compress.
// A stepper walks each instruction with one operand request per step. Slides
// stream the source in group order through a byte funnel that holds the
// previous group, vrgather first copies the source register group into a
// local buffer with one copy per lane and then reads one element per lane per
// cycle, and vcompress packs one source group per cycle into an accumulator.
`include "mvu_assert.svh"

module mvu_perm_move
  import mvu_pkg::*;
(
  input logic clk_i,
  // Assertions sample the reset synchronously through disable iff
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Dispatch
  input  logic  disp_valid_i,
  output logic  disp_ready_o,
  input  disp_t disp_i,

  // Operand requests and operands
  output logic    rq_valid_o,
  input  logic    rq_ready_i,
  output op_req_t rq_o,
  input  logic    opnd_valid_i,
  output logic    opnd_ready_o,
  input  opnd_t   opnd_i,

  // Register file write
  output logic    wr_valid_o,
  input  logic    wr_ready_i,
  output wr_req_t wr_o,

  // Completion
  output logic cpl_valid_o,
  output cpl_t cpl_o,

  // No instruction held and no request, operand or write outstanding
  output logic idle_o
);

  localparam int unsigned Entries = 2;
  localparam int unsigned StepW = 4;
  localparam int unsigned CountW = StepW + 1;
  localparam int unsigned ByteW = $clog2(GROUP_BYTES);
  localparam int unsigned RegGroups = 16;
  localparam int unsigned RowW = $clog2(RegGroups);
  localparam int unsigned SliceW = 2 * LANE_W;
  localparam int unsigned OutstandingW = 6;
  localparam int unsigned MaskGroupElems = GROUP_W;

  // Step tag carried in ctx
  localparam int unsigned CtxEntry = 0;
  localparam int unsigned CtxPre = 1;
  localparam int unsigned CtxFinal = 2;
  localparam int unsigned CtxFresh = 3;
  localparam int unsigned CtxSource = 4;
  localparam int unsigned CtxExtra = 5;
  localparam int unsigned CtxKind = 6;
  localparam int unsigned CtxStep = 8;
  localparam int unsigned CtxUsed = CtxStep + StepW;

  typedef enum logic [1:0] {
    MOVE_UP       = 2'd0,
    MOVE_DOWN     = 2'd1,
    MOVE_GATHER   = 2'd2,
    MOVE_COMPRESS = 2'd3
  } move_kind_e;

  typedef struct packed {
    move_kind_e        kind;
    logic              insert;
    logic              index_scalar;
    logic              index16;
    logic              empty;
    vsew_e             sew;
    logic              vm;
    logic [VL_W-1:0]   vl;
    logic [VL_W-1:0]   vlmax;
    logic [VL_W-1:0]   lower;
    logic [VL_W-1:0]   insert_at;
    logic [ByteW-1:0]  shift;
    logic [CountW-1:0] src_skip;
    logic [CountW-1:0] src_groups;
    logic [CountW-1:0] pre_steps;
    logic [StepW-1:0]  first_dst;
    logic [StepW-1:0]  last_dst;
    logic [StepW-1:0]  fill_base;
    logic [VREG_W-1:0] vd;
    logic [VREG_W-1:0] vs1;
    logic [VREG_W-1:0] vs2;
    logic [XLEN-1:0]   scalar;
    logic [SLOT_W-1:0] slot;
  } entry_t;

  function automatic logic [2:0] elem_log(input vsew_e sew);
    return 3'(ByteW) - 3'(sew);
  endfunction

  function automatic logic [GROUP_BYTES-1:0] byte_enables(input logic [MASK_STEP_W-1:0] elems,
                                                          input vsew_e sew);
    logic [GROUP_BYTES-1:0] bytes;
    for (int index = 0; index < GROUP_BYTES; index++) begin
      unique case (sew)
        SEW_8:   bytes[index] = elems[index];
        SEW_16:  bytes[index] = elems[index/2];
        SEW_32:  bytes[index] = elems[index/4];
        default: bytes[index] = elems[index/8];
      endcase
    end
    return bytes;
  endfunction

  function automatic logic [LANE_W-1:0] width_mask(input vsew_e sew);
    return LANE_W'({LANE_W{1'b1}} >> (LANE_W - sew_bits(sew)));
  endfunction

  // Active elements of destination group d: body below vl, at or above lower
  function automatic logic [MASK_STEP_W-1:0] body_elems(
      input vsew_e sew, input logic [StepW-1:0] dst, input logic [VL_W-1:0] vl,
      input logic [VL_W-1:0] lower);
    logic [MASK_STEP_W-1:0] elems;
    logic [VL_W:0] base;
    base = (VL_W + 1)'(dst) << elem_log(sew);
    for (int k = 0; k < MASK_STEP_W; k++) begin
      elems[k] = (k < (MASK_STEP_W >> sew)) && (base + (VL_W + 1)'(k) < (VL_W + 1)'(vl)) &&
          (base + (VL_W + 1)'(k) >= (VL_W + 1)'(lower));
    end
    return elems;
  endfunction

  function automatic opnd_sel_t source(input logic [GROUP_IDX_W-1:0] group, input vsew_e sew,
                                       input logic last);
    opnd_sel_t sel;
    sel = '0;
    sel.valid = 1'b1;
    sel.read = 1'b1;
    sel.group = group;
    sel.last = last;
    sel.eew = sew;
    return sel;
  endfunction

  // Dispatch decode

  uop_t   disp_uop;
  entry_t disp_entry;
  logic   disp_fire;

  assign disp_uop = disp_i.uop;

  always_comb begin
    perm_op_e op;
    logic [VL_W:0] reg_bytes;
    logic [VL_W+3:0] vl_bytes;
    logic [VL_W+3:0] offset_bytes;
    logic [XLEN-1:0] offset;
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
    disp_entry.src_groups = (reg_bytes <= (VL_W + 1)'(GROUP_BYTES)) ? CountW'(1) :
        CountW'(reg_bytes >> ByteW);

    vl_bytes = (VL_W + 4)'(disp_uop.vl) << disp_uop.sew;
    disp_entry.last_dst = StepW'((vl_bytes - 1'b1) >> ByteW);

    slide_down = op inside {PERM_SLIDEDOWN, PERM_SLIDE1DOWN, PERM_FSLIDE1DOWN};
    disp_entry.insert = op inside {PERM_SLIDE1UP, PERM_SLIDE1DOWN, PERM_FSLIDE1UP,
        PERM_FSLIDE1DOWN};
    offset = disp_entry.insert ? XLEN'(1) : disp_uop.scalar;
    offset_bytes = (VL_W + 4)'(offset[VL_W-1:0]) << disp_uop.sew;
    disp_entry.insert_at = slide_down ? disp_uop.vl - 1'b1 : '0;
    disp_entry.empty = (disp_uop.vl == '0);

    unique case (op)
      PERM_SLIDEUP, PERM_SLIDE1UP, PERM_FSLIDE1UP: begin
        disp_entry.kind = MOVE_UP;
        disp_entry.lower = disp_entry.insert ? '0 : offset[VL_W-1:0];
        disp_entry.shift = offset_bytes[ByteW-1:0];
        disp_entry.src_skip = CountW'(offset_bytes >> ByteW);
        disp_entry.first_dst = StepW'(offset_bytes >> ByteW);
        if (!disp_entry.insert && offset >= XLEN'(disp_uop.vl)) disp_entry.empty = 1'b1;
      end
      PERM_SLIDEDOWN, PERM_SLIDE1DOWN, PERM_FSLIDE1DOWN: begin
        disp_entry.kind = MOVE_DOWN;
        if (offset >= XLEN'(disp_entry.vlmax)) begin
          disp_entry.src_skip = CountW'(RegGroups);
        end else begin
          disp_entry.shift = offset_bytes[ByteW-1:0];
          disp_entry.src_skip = CountW'(offset_bytes >> ByteW);
          disp_entry.pre_steps = CountW'(1);
        end
      end
      PERM_RGATHER, PERM_RGATHEREI16: begin
        disp_entry.kind = MOVE_GATHER;
        disp_entry.index16 = (op == PERM_RGATHEREI16);
        disp_entry.index_scalar = (disp_uop.src_a != SRC_VEC) && (op == PERM_RGATHER);
        if (!disp_entry.index_scalar) begin
          disp_entry.pre_steps = disp_entry.src_groups;
        end else if (disp_uop.scalar < XLEN'(disp_entry.vlmax)) begin
          disp_entry.pre_steps = CountW'(1);
          disp_entry.fill_base = StepW'(((VL_W + 4)'(disp_uop.scalar[VL_W-1:0]) <<
                                         disp_uop.sew) >> ByteW);
        end
      end
      default: disp_entry.kind = MOVE_COMPRESS;
    endcase
  end

  // Instruction ring, completed in order

  entry_t       ring_q       [Entries];
  logic         alloc_ptr_q;
  logic         step_ptr_q;
  logic         head_ptr_q;
  logic   [1:0] ring_count_q;
  logic   [1:0] step_count_q;
  logic         step_done;
  logic         retire;

  assign disp_ready_o = (ring_count_q != 2'(Entries));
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
      if (retire) head_ptr_q <= !head_ptr_q;
      ring_count_q <= ring_count_q + 2'(disp_fire) - 2'(retire);
      step_count_q <= step_count_q + 2'(disp_fire) - 2'(step_done);
    end
  end

  // Stepper and request register

  entry_t                     head;
  logic                       head_fresh_q;
  logic    [      CountW-1:0] pre_left_q;
  logic    [       StepW-1:0] dst_q;
  logic                       rq_valid_q;
  op_req_t                    rq_q;
  op_req_t                    rq_d;
  logic                       rq_load;
  logic                       step_issue;
  logic                       step_final;
  logic                       empty_retire;
  logic                       backend_idle;
  logic    [      CountW-1:0] pre_left;
  logic    [       StepW-1:0] dst;
  logic    [OutstandingW-1:0] outstanding_q;

  always_comb begin
    logic pre;
    logic [StepW-1:0] fill_row;
    logic [GROUP_IDX_W-1:0] vs1_base;
    logic [GROUP_IDX_W-1:0] vs2_base;
    logic [ELEM_IDX_W:0] elem_base;
    logic [7:0] next_base;
    logic [CountW:0] down_group;

    head = ring_q[step_ptr_q];
    pre_left = head_fresh_q ? head.pre_steps : pre_left_q;
    dst = head_fresh_q ? head.first_dst : dst_q;
    pre = (pre_left != '0);
    step_final = !pre && (dst == head.last_dst);
    fill_row = head.fill_base + StepW'(head.pre_steps - pre_left);

    rq_load = !rq_valid_q || rq_ready_i;
    step_issue = (step_count_q != '0) && !head.empty && rq_load;
    empty_retire = (step_count_q != '0) && head.empty && backend_idle;
    step_done = (step_issue && step_final) || empty_retire;

    vs1_base = {head.vs1, 1'b0};
    vs2_base = {head.vs2, 1'b0};
    elem_base = (ELEM_IDX_W + 1)'(dst) << elem_log(head.sew);
    next_base = elem_base[7:0] + (8'd1 << elem_log(head.sew));
    down_group = (CountW + 1)'(head.src_skip) + (CountW + 1)'(dst) + 1'b1;

    rq_d = '0;
    rq_d.slot = head.slot;
    rq_d.ctx[CtxEntry] = step_ptr_q;
    rq_d.ctx[CtxPre] = pre;
    rq_d.ctx[CtxFinal] = step_final;
    rq_d.ctx[CtxFresh] = head_fresh_q;
    rq_d.ctx[CtxKind+:2] = head.kind;
    rq_d.ctx[CtxStep+:StepW] = pre ? fill_row : dst;

    if (pre) begin
      // Slide-down priming read, or one group of the gather buffer fill
      rq_d.ctx[CtxSource] = 1'b1;
      if (head.kind == MOVE_DOWN) begin
        rq_d.b = source(vs2_base + GROUP_IDX_W'(head.src_skip), head.sew, 1'b1);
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
          rq_d.ctx[CtxSource] = 1'b1;
          rq_d.b =
              source(vs2_base + GROUP_IDX_W'(dst) - GROUP_IDX_W'(head.src_skip), head.sew, 1'b1);
        end
        MOVE_DOWN: begin
          if (down_group < (CountW + 1)'(head.src_groups)) begin
            rq_d.ctx[CtxSource] = 1'b1;
            rq_d.b = source(vs2_base + GROUP_IDX_W'(down_group), head.sew, 1'b1);
          end
        end
        MOVE_GATHER: begin
          // Index groups: at SEW 8 vrgatherei16 needs two per destination group
          if (!head.index_scalar) begin
            if (!head.index16) begin
              rq_d.a = source(vs1_base + GROUP_IDX_W'(dst), head.sew, 1'b0);
            end else begin
              unique case (head.sew)
                SEW_8: begin
                  rq_d.a = source(vs1_base + GROUP_IDX_W'({dst, 1'b0}), SEW_16, 1'b0);
                  if ((VL_W + 1)'(elem_base) + (VL_W + 1)'(GROUP_BYTES / 2) <
                      (VL_W + 1)'(head.vl)) begin
                    rq_d.ctx[CtxExtra] = 1'b1;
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
          // vs1 holds the selection mask, one group per 256 elements
          rq_d.ctx[CtxSource] = 1'b1;
          rq_d.b = source(vs2_base + GROUP_IDX_W'(dst), head.sew, 1'b0);
          if (elem_base[7:0] == 8'd0) begin
            rq_d.ctx[CtxExtra] = 1'b1;
            rq_d.a =
                source(vs1_base + GROUP_IDX_W'(elem_base >> $clog2(MaskGroupElems)), SEW_8, 1'b0);
          end
        end
      endcase
    end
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

  // Operand routing. Each datapath takes an operand only when the others hold
  // nothing, so writes and completions leave in step order.

  entry_t     opnd_entry;
  move_kind_e opnd_kind;
  logic       opnd_pre;
  logic       opnd_fire;
  logic       slide_take;
  logic       fill_take;
  logic       index_take;
  logic       pack_take;
  logic       slide_ready;
  logic       fill_ready;
  logic       index_ready;
  logic       pack_ready;

  logic       w_free;
  logic       gather_index_valid_q;
  logic       gather_index_free;
  logic       gather_read_valid_q;
  logic       pack_valid_q;
  logic       pack_free;
  logic       flush_q;

  assign opnd_entry = ring_q[opnd_i.ctx[CtxEntry]];
  assign opnd_kind = move_kind_e'(opnd_i.ctx[CtxKind+:2]);
  assign opnd_pre = opnd_i.ctx[CtxPre];

  assign slide_ready = w_free && !gather_index_valid_q && !gather_read_valid_q && !pack_valid_q &&
      !flush_q;
  assign fill_ready = !gather_index_valid_q && !pack_valid_q && !flush_q;
  assign index_ready = gather_index_free && !pack_valid_q && !flush_q;
  assign pack_ready = pack_free && !gather_index_valid_q && !gather_read_valid_q;

  always_comb begin
    unique case (opnd_kind)
      MOVE_UP, MOVE_DOWN: opnd_ready_o = slide_ready;
      MOVE_GATHER: opnd_ready_o = opnd_pre ? fill_ready : index_ready;
      default: opnd_ready_o = pack_ready;
    endcase
  end

  assign opnd_fire  = opnd_valid_i && opnd_ready_o;
  assign slide_take = opnd_fire && opnd_kind inside {MOVE_UP, MOVE_DOWN};
  assign fill_take  = opnd_fire && opnd_kind == MOVE_GATHER && opnd_pre;
  assign index_take = opnd_fire && opnd_kind == MOVE_GATHER && !opnd_pre;
  assign pack_take  = opnd_fire && opnd_kind == MOVE_COMPRESS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(rq_valid_o && rq_ready_i) -
          OutstandingW'(opnd_fire);
    end
  end

  // Write stage inputs
  logic    slide_load;
  wr_req_t slide_wr;
  logic    gather_load;
  wr_req_t gather_wr;
  logic    pack_load;
  logic    pack_write;
  logic    pack_final;
  wr_req_t pack_wr;

  // Slide funnel. The window holds the source group read by this step above
  // the one read by the step before, and a byte shift picks the destination.

  logic [GROUP_W-1:0] held_q;
  logic [GROUP_W-1:0] slide_new;

  always_comb begin
    logic [GROUP_BYTES-1:0] keep;
    logic [GROUP_W-1:0] held;
    logic [2*GROUP_W-1:0] window;
    logic [ByteW:0] amount;
    logic [GROUP_W-1:0] moved;
    logic [StepW-1:0] step;
    logic [VL_W:0] base;
    logic [VL_W:0] insert_offset;
    logic [MASK_STEP_W-1:0] insert_elem;
    logic [GROUP_BYTES-1:0] insert_bytes;
    logic [GROUP_W-1:0] insert_data;
    logic [MASK_STEP_W-1:0] active;

    // Source bytes past VLMAX of a fractional register group read as zero
    for (int index = 0; index < GROUP_BYTES; index++) begin
      keep[index] = ((VL_W + 1)'(index) < ((VL_W + 1)'(opnd_entry.vlmax) << opnd_entry.sew));
    end
    for (int index = 0; index < GROUP_W; index++) begin
      slide_new[index] = opnd_i.ctx[CtxSource] && opnd_i.b[index] && keep[index/8];
    end
    held = opnd_i.ctx[CtxFresh] ? '0 : held_q;
    window = {slide_new, held};
    amount = (opnd_kind == MOVE_UP) ? (ByteW + 1)'(GROUP_BYTES) - (ByteW + 1)'(opnd_entry.shift) :
        (ByteW + 1)'(opnd_entry.shift);
    moved = GROUP_W'(window >> {amount, 3'b000});

    // Scalar of vslide1up and vslide1down
    step = opnd_i.ctx[CtxStep+:StepW];
    base = (VL_W + 1)'(step) << elem_log(opnd_entry.sew);
    insert_offset = (VL_W + 1)'(opnd_entry.insert_at) - base;
    insert_elem = '0;
    if (opnd_entry.insert && (VL_W + 1)'(opnd_entry.insert_at) >= base &&
        insert_offset < (VL_W + 1)'(MASK_STEP_W >> opnd_entry.sew)) begin
      insert_elem[insert_offset[ByteW-1:0]] = 1'b1;
    end
    insert_bytes = byte_enables(insert_elem, opnd_entry.sew);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      unique case (opnd_entry.sew)
        SEW_8:   insert_data[LANE_W*lane+:LANE_W] = {8{opnd_entry.scalar[7:0]}};
        SEW_16:  insert_data[LANE_W*lane+:LANE_W] = {4{opnd_entry.scalar[15:0]}};
        SEW_32:  insert_data[LANE_W*lane+:LANE_W] = {2{opnd_entry.scalar[31:0]}};
        default: insert_data[LANE_W*lane+:LANE_W] = opnd_entry.scalar;
      endcase
    end
    for (int index = 0; index < GROUP_BYTES; index++) begin
      if (insert_bytes[index]) moved[8*index+:8] = insert_data[8*index+:8];
    end

    active = body_elems(opnd_entry.sew, step, opnd_entry.vl, opnd_entry.lower);
    if (!opnd_entry.vm) active &= opnd_i.mask;

    slide_load = slide_take && !opnd_pre;
    slide_wr = '0;
    slide_wr.slot = opnd_entry.slot;
    slide_wr.group = {opnd_entry.vd, 1'b0} + GROUP_IDX_W'(step);
    slide_wr.kind = WR_FULL;
    slide_wr.data = moved;
    slide_wr.be = byte_enables(active, opnd_entry.sew);
    slide_wr.last = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (slide_take) begin
      held_q <= slide_new;
    end
  end

  // Gather buffer, one copy of the source register group per lane

  logic [     RowW-1:0] fill_row;
  logic [NUM_LANES-1:0] lane_read;
  logic [     RowW-1:0] lane_row  [NUM_LANES];
  logic [  GROUP_W-1:0] lane_data [NUM_LANES];

  assign fill_row = opnd_i.ctx[CtxStep+:StepW];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_buffer
    mvu_ram_1r1w #(
        .DEPTH(RegGroups),
        .WIDTH(GROUP_W)
    ) u_buffer (
        .clk_i    (clk_i),
        .rd_en_i  (lane_read[lane]),
        .rd_addr_i(lane_row[lane]),
        .rd_data_o(lane_data[lane]),
        .wr_en_i  (fill_take),
        .wr_addr_i(fill_row),
        .wr_data_i(opnd_i.b),
        .wr_mask_i('1)
    );
  end

  // Index stage: holds the index group of one destination group and hands
  // each lane one index per cycle, the lane's own elements in order

  entry_t                   index_entry;
  logic                     index_entry_ptr_q;
  logic   [      StepW-1:0] index_dst_q;
  logic                     index_final_q;
  logic   [MASK_STEP_W-1:0] index_active_q;
  logic   [     SliceW-1:0] index_slice_q     [NUM_LANES];
  logic   [            2:0] index_cycle_q;
  logic   [            2:0] index_cycles;
  logic                     index_advance;
  logic                     index_done;
  logic                     gather_read_free;
  vsew_e                    index_width;

  assign index_entry = ring_q[index_entry_ptr_q];
  assign index_width = index_entry.index16 ? SEW_16 : index_entry.sew;
  assign index_cycles = 3'(((MASK_STEP_W / NUM_LANES) >> index_entry.sew) - 1);
  assign index_advance = gather_index_valid_q && gather_read_free;
  assign index_done = index_advance && (index_cycle_q == index_cycles);
  assign gather_index_free = !gather_index_valid_q || index_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_index_valid_q <= 1'b0;
      index_cycle_q <= '0;
    end else begin
      if (index_take) begin
        gather_index_valid_q <= 1'b1;
        index_cycle_q <= '0;
      end else if (index_done) begin
        gather_index_valid_q <= 1'b0;
      end else if (index_advance) begin
        index_cycle_q <= index_cycle_q + 1'b1;
      end
    end
  end

  logic [MASK_STEP_W-1:0] index_active;
  logic [     SliceW-1:0] index_slice  [NUM_LANES];

  always_comb begin
    logic [StepW-1:0] step;
    logic [2*GROUP_W-1:0] pair;
    step = opnd_i.ctx[CtxStep+:StepW];
    index_active = body_elems(opnd_entry.sew, step, opnd_entry.vl, '0);
    if (!opnd_entry.vm) index_active &= opnd_i.mask;
    pair = {opnd_i.ctx[CtxExtra] ? opnd_i.b : '0, opnd_i.a};
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!opnd_entry.index16 || opnd_entry.sew == SEW_16) begin
        index_slice[lane] = SliceW'(opnd_i.a[LANE_W*lane+:LANE_W]);
      end else begin
        unique case (opnd_entry.sew)
          SEW_8:   index_slice[lane] = pair[SliceW*lane+:SliceW];
          SEW_32:  index_slice[lane] = SliceW'(opnd_i.a[128*step[0]+32*lane+:32]);
          default: index_slice[lane] = SliceW'(opnd_i.a[64*step[1:0]+16*lane+:16]);
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (index_take) begin
      index_entry_ptr_q <= opnd_i.ctx[CtxEntry];
      index_dst_q <= opnd_i.ctx[CtxStep+:StepW];
      index_final_q <= opnd_i.ctx[CtxFinal];
      index_active_q <= index_active;
      index_slice_q <= index_slice;
    end else if (index_advance) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        index_slice_q[lane] <= index_slice_q[lane] >> sew_bits(index_width);
      end
    end
  end

  // Buffer read per lane: indices at or past VLMAX read as zero
  logic [NUM_LANES-1:0] read_in_range;
  logic [    ByteW-1:0] read_offset   [NUM_LANES];

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [XLEN-1:0] index;
      logic [VL_W+3:0] byte_address;
      index = index_entry.index_scalar ? index_entry.scalar :
          XLEN'(index_slice_q[lane]) & width_mask(index_width);
      read_in_range[lane] = (index < XLEN'(index_entry.vlmax));
      byte_address = (VL_W + 4)'(index[VL_W-1:0]) << index_entry.sew;
      lane_row[lane] = RowW'(byte_address >> ByteW);
      read_offset[lane] = byte_address[ByteW-1:0];
      lane_read[lane] = index_advance;
    end
  end

  // Element stage: the buffer word arrives, each lane shifts its element
  // into its result word

  logic                     read_entry_ptr_q;
  logic   [      StepW-1:0] read_dst_q;
  logic                     read_final_q;
  logic                     read_end_q;
  logic   [MASK_STEP_W-1:0] read_active_q;
  logic   [  NUM_LANES-1:0] read_in_range_q;
  logic   [      ByteW-1:0] read_offset_q    [NUM_LANES];
  logic   [     LANE_W-1:0] gather_word_q    [NUM_LANES];
  logic   [     LANE_W-1:0] gather_word      [NUM_LANES];
  entry_t                   read_entry;
  logic                     read_advance;

  assign read_entry = ring_q[read_entry_ptr_q];
  assign read_advance = gather_read_valid_q && (!read_end_q || w_free);
  assign gather_read_free = !gather_read_valid_q || read_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_read_valid_q <= 1'b0;
    end else if (gather_read_free) begin
      gather_read_valid_q <= index_advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (index_advance) begin
      read_entry_ptr_q <= index_entry_ptr_q;
      read_dst_q <= index_dst_q;
      read_final_q <= index_final_q;
      read_end_q <= (index_cycle_q == index_cycles);
      read_active_q <= index_active_q;
      read_in_range_q <= read_in_range;
      read_offset_q <= read_offset;
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [LANE_W-1:0] element;
      element = LANE_W'(lane_data[lane] >> {read_offset_q[lane], 3'b000}) &
          width_mask(read_entry.sew);
      if (!read_in_range_q[lane]) element = '0;
      unique case (read_entry.sew)
        SEW_8:   gather_word[lane] = {element[7:0], gather_word_q[lane][LANE_W-1:8]};
        SEW_16:  gather_word[lane] = {element[15:0], gather_word_q[lane][LANE_W-1:16]};
        SEW_32:  gather_word[lane] = {element[31:0], gather_word_q[lane][LANE_W-1:32]};
        default: gather_word[lane] = element;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_advance) begin
      gather_word_q <= gather_word;
    end
  end

  always_comb begin
    gather_load = read_advance && read_end_q;
    gather_wr = '0;
    gather_wr.slot = read_entry.slot;
    gather_wr.group = {read_entry.vd, 1'b0} + GROUP_IDX_W'(read_dst_q);
    gather_wr.kind = WR_FULL;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      gather_wr.data[LANE_W*lane+:LANE_W] = gather_word[lane];
    end
    gather_wr.be   = byte_enables(read_active_q, read_entry.sew);
    gather_wr.last = 1'b1;
  end

  // Compress, first stage: select the elements of one source group and close
  // them up towards byte 0. A byte moves down by the number of dropped bytes
  // below it, one bit of that distance per level from the lowest, so no two
  // kept bytes ever meet.

  logic [GROUP_W-1:0] select_q;
  logic               pack_entry_ptr_q;
  logic               pack_fresh_q;
  logic               pack_final_q;
  logic [GROUP_W-1:0] pack_data_q;
  logic [    ByteW:0] pack_count_q;

  logic [GROUP_W-1:0] select_next;
  logic [GROUP_W-1:0] pack_data;
  logic [    ByteW:0] pack_count;

  always_comb begin
    logic [GROUP_W-1:0] selection;
    logic [MASK_STEP_W-1:0] chosen;
    logic [GROUP_BYTES-1:0] keep;
    logic [ByteW:0] drop_below[GROUP_BYTES];
    logic [ByteW:0] sum[GROUP_BYTES];
    logic [7:0] data[GROUP_BYTES];
    logic [GROUP_BYTES-1:0] live;
    logic [StepW-1:0] step;

    step = opnd_i.ctx[CtxStep+:StepW];
    selection = opnd_i.ctx[CtxExtra] ? opnd_i.a : select_q;
    chosen = selection[MASK_STEP_W-1:0] & body_elems(opnd_entry.sew, step, opnd_entry.vl, '0);
    select_next = selection >> (MASK_STEP_W >> opnd_entry.sew);
    keep = byte_enables(chosen, opnd_entry.sew);

    // Dropped bytes below each byte, as a parallel prefix count
    for (int index = 0; index < GROUP_BYTES; index++) begin
      sum[index] = (ByteW + 1)'(!keep[index]);
    end
    for (int level = 0; level < ByteW; level++) begin
      for (int index = GROUP_BYTES - 1; index >= 0; index--) begin
        if (index >= (1 << level)) sum[index] = sum[index] + sum[index-(1<<level)];
      end
    end
    for (int index = 0; index < GROUP_BYTES; index++) begin
      drop_below[index] = sum[index] - (ByteW + 1)'(!keep[index]);
      data[index] = opnd_i.b[8*index+:8];
      live[index] = keep[index];
    end
    pack_count = (ByteW + 1)'(GROUP_BYTES) - sum[GROUP_BYTES-1];

    for (int level = 0; level < ByteW; level++) begin
      for (int index = 0; index < GROUP_BYTES; index++) begin
        if (index + (1 << level) < GROUP_BYTES && live[index+(1<<level)] &&
            drop_below[index+(1<<level)][level]) begin
          data[index] = data[index+(1<<level)];
          drop_below[index] = drop_below[index+(1<<level)];
          live[index] = 1'b1;
        end else if (live[index] && drop_below[index][level]) begin
          live[index] = 1'b0;
        end
      end
    end

    for (int index = 0; index < GROUP_BYTES; index++) begin
      pack_data[8*index+:8] = live[index] ? data[index] : 8'd0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_take) begin
      select_q <= select_next;
      pack_data_q <= pack_data;
      pack_count_q <= pack_count;
      pack_entry_ptr_q <= opnd_i.ctx[CtxEntry];
      pack_fresh_q <= opnd_i.ctx[CtxFresh];
      pack_final_q <= opnd_i.ctx[CtxFinal];
    end
  end

  // Compress, second stage: append the packed bytes to the accumulator and
  // write every destination group as it fills, then the partial one at the end

  entry_t               pack_entry;
  logic   [GROUP_W-1:0] acc_q;
  logic   [  ByteW-1:0] acc_fill_q;
  logic   [  StepW-1:0] acc_dst_q;
  logic   [GROUP_W-1:0] acc_next;
  logic   [  ByteW-1:0] acc_fill_next;
  logic   [  StepW-1:0] acc_dst_next;
  logic                 pack_full;
  logic   [GROUP_W-1:0] pack_full_data;
  logic                 pack_advance;
  logic                 flush_write;

  assign pack_entry = ring_q[pack_entry_ptr_q];

  always_comb begin
    logic [GROUP_W-1:0] acc;
    logic [ByteW-1:0] fill;
    logic [StepW-1:0] dst_group;
    logic [2*GROUP_W-1:0] placed;
    logic [ByteW+1:0] total;

    acc = pack_fresh_q ? '0 : acc_q;
    fill = pack_fresh_q ? '0 : acc_fill_q;
    dst_group = pack_fresh_q ? '0 : acc_dst_q;
    placed = (2 * GROUP_W)'(pack_data_q) << {fill, 3'b000};
    total = (ByteW + 2)'(fill) + (ByteW + 2)'(pack_count_q);
    pack_full = (total >= (ByteW + 2)'(GROUP_BYTES));
    pack_full_data = acc | placed[GROUP_W-1:0];
    if (pack_full) begin
      acc_next = placed[2*GROUP_W-1:GROUP_W];
      acc_dst_next = dst_group + 1'b1;
    end else begin
      acc_next = pack_full_data;
      acc_dst_next = dst_group;
    end
    acc_fill_next = total[ByteW-1:0];
  end

  assign flush_write = flush_q && w_free;
  assign pack_advance = pack_valid_q && !flush_q && w_free;
  assign pack_free = !pack_valid_q || pack_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_valid_q <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      if (pack_free) pack_valid_q <= pack_take;
      if (flush_write) begin
        flush_q <= 1'b0;
      end else if (pack_advance && pack_final_q && acc_fill_next != '0) begin
        flush_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_advance) begin
      acc_q <= acc_next;
      acc_fill_q <= acc_fill_next;
      acc_dst_q <= acc_dst_next;
    end
  end

  always_comb begin
    logic [GROUP_BYTES-1:0] partial;
    for (int index = 0; index < GROUP_BYTES; index++) begin
      partial[index] = (ByteW'(index) < acc_fill_q);
    end

    pack_wr = '0;
    pack_wr.slot = pack_entry.slot;
    pack_wr.kind = WR_FULL;
    pack_wr.last = 1'b1;
    if (flush_q) begin
      pack_load = flush_write;
      pack_write = 1'b1;
      pack_final = 1'b1;
      pack_wr.group = {pack_entry.vd, 1'b0} + GROUP_IDX_W'(acc_dst_q);
      pack_wr.data = acc_q;
      pack_wr.be = partial;
    end else begin
      pack_load = pack_advance && (pack_full || pack_final_q);
      pack_write = pack_full;
      pack_final = pack_final_q && (acc_fill_next == '0);
      pack_wr.group = {pack_entry.vd, 1'b0} + GROUP_IDX_W'(acc_dst_next - StepW'(pack_full));
      pack_wr.data = pack_full_data;
      pack_wr.be = '1;
    end
  end

  // Write stage and completion

  logic    w_valid_q;
  logic    w_write_q;
  logic    w_final_q;
  wr_req_t w_req_q;
  logic    w_drain;
  logic    w_load;
  logic    cpl_valid_q;
  logic [SLOT_W-1:0] cpl_slot_q;

  // A destination group with no active element is still written, with every
  // enable off, so that the scoreboard sees it written before completion
  assign w_drain = w_valid_q && (!w_write_q || wr_ready_i);
  assign w_free  = !w_valid_q || w_drain;
  assign w_load  = slide_load || gather_load || pack_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_write_q <= 1'b0;
      w_final_q <= 1'b0;
    end else if (w_free) begin
      w_valid_q <= w_load;
      w_write_q <= slide_load || gather_load || (pack_load && pack_write);
      w_final_q <= (slide_load && opnd_i.ctx[CtxFinal]) || (gather_load && read_final_q) ||
          (pack_load && pack_final);
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      unique case (1'b1)
        slide_load:  w_req_q <= slide_wr;
        gather_load: w_req_q <= gather_wr;
        default:     w_req_q <= pack_wr;
      endcase
    end
  end

  assign wr_valid_o = w_valid_q && w_write_q;
  assign wr_o = w_req_q;

  assign retire = (w_drain && w_final_q) || empty_retire;
  assign backend_idle = !rq_valid_q && (outstanding_q == '0) && !gather_index_valid_q &&
      !gather_read_valid_q && !pack_valid_q && !flush_q && !w_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
      cpl_slot_q  <= '0;
    end else begin
      cpl_valid_q <= retire;
      if (retire) cpl_slot_q <= ring_q[head_ptr_q].slot;
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = '{slot: cpl_slot_q, default: '0};
  assign idle_o = (ring_count_q == '0) && !cpl_valid_q;

  // Decode fields this engine does not use
  logic unused_fields;
  assign unused_fields = ^{disp_uop.unit, disp_uop.eew_d, disp_uop.eew_a, disp_uop.eew_b,
                           disp_uop.mask_dst, disp_uop.vstart, disp_uop.vta, disp_uop.vma,
                           disp_uop.rs2, disp_uop.frm, disp_uop.vxrm, disp_uop.mem,
                           disp_uop.rd_groups, disp_uop.wr_groups, opnd_i.slot, opnd_i.c,
                           opnd_i.ctx[CTX_W-1:CtxUsed], head, index_entry, read_entry, pack_entry,
                           opnd_entry, rq_load};

  // Checks

  `MVU_ASSERT_INIT(CtxFits, CtxUsed <= CTX_W)
  `MVU_ASSERT_KNOWN(DispValidKnown, disp_valid_i, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(RqValidKnown, rq_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(WrValidKnown, wr_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(CplValidKnown, cpl_valid_o, clk_i, rst_ni)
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
  `MVU_ASSERT_STABLE(WrStable, wr_valid_o, wr_ready_i, wr_o, clk_i, rst_ni)
  `MVU_ASSERT(RingNotOver, ring_count_q <= 2'(Entries) && step_count_q <= ring_count_q, clk_i,
              rst_ni)
  `MVU_ASSERT(OperandExpected, opnd_valid_i |-> outstanding_q != '0, clk_i, rst_ni)
  `MVU_ASSERT(OperandFromOwnRing, opnd_valid_i |-> ring_count_q != '0, clk_i, rst_ni)
  `MVU_ASSERT(OneWriteSource, $onehot0({slide_load, gather_load, pack_load}), clk_i, rst_ni)
  `MVU_ASSERT(WriteSlotIsHead, wr_valid_o |-> wr_o.slot == ring_q[head_ptr_q].slot, clk_i, rst_ni)
  `MVU_ASSERT(PackedCountFits, pack_valid_q |-> pack_count_q <= (ByteW + 1)'(GROUP_BYTES), clk_i,
              rst_ni)

endmodule
