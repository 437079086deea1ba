// Mask engine of the permutation unit: mask logic, vcpop, vfirst, vmsbf,
// vmsif, vmsof, viota, vid and the scalar moves. A stepper walks each
// instruction in order, one operand request per mask group (256 mask bits)
// or per destination group for viota and vid. Operands are latched, computed
// in one stage with the running count or found bit carried from the previous
// step, and written from a write stage that splits a group whose enables are
// not whole bytes into a byte-enabled full write and 32-bit mask runs.
`include "mvu_assert.svh"

module mvu_perm_mask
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

  // viota and vid at LMUL 8 take 16 steps, every other instruction one or two
  localparam int unsigned StepW = 4;
  localparam int unsigned CtxFinal = StepW;
  localparam int unsigned ElemLogMax = $clog2(MAX_GROUP_ELEMS);
  localparam int unsigned ElemCountW = ElemLogMax + 1;
  localparam int unsigned MaskGroupLog = $clog2(GROUP_W);
  localparam int unsigned WindowW = 32;
  localparam int unsigned NumWindows = GROUP_W / WindowW;
  localparam int unsigned WindowIdxW = $clog2(NumWindows);
  localparam int unsigned CountW = VL_W;

  typedef enum logic [2:0] {
    KIND_LOGIC,
    KIND_COUNT,
    KIND_SET,
    KIND_IOTA,
    KIND_ID,
    KIND_TO_SCALAR,
    KIND_FROM_SCALAR
  } kind_e;

  typedef struct packed {
    perm_op_e          op;
    kind_e             kind;
    vsew_e             sew;
    logic              vm;
    logic              empty;
    logic [VL_W-1:0]   vl;
    logic [StepW-1:0]  final_step;
    logic [VREG_W-1:0] vd;
    logic [VREG_W-1:0] vs1;
    logic [VREG_W-1:0] vs2;
    logic [XLEN-1:0]   scalar;
  } entry_t;

  function automatic kind_e kind_of(input perm_op_e op);
    unique case (op)
      PERM_CPOP, PERM_FIRST: return KIND_COUNT;
      PERM_MSBF, PERM_MSIF, PERM_MSOF: return KIND_SET;
      PERM_IOTA: return KIND_IOTA;
      PERM_ID: return KIND_ID;
      PERM_MV_X_S, PERM_FMV_F_S: return KIND_TO_SCALAR;
      PERM_MV_S_X, PERM_FMV_S_F: return KIND_FROM_SCALAR;
      default: return KIND_LOGIC;
    endcase
  endfunction

  // Elements per group at SEW, as a power of two
  function automatic logic [2:0] elem_log(input vsew_e sew);
    return 3'(ElemLogMax) - 3'(sew);
  endfunction

  function automatic opnd_sel_t read_group(input logic [GROUP_IDX_W-1:0] group, input logic last,
                                           input vsew_e sew);
    opnd_sel_t sel;
    sel = '0;
    sel.valid = 1'b1;
    sel.read = 1'b1;
    sel.group = group;
    sel.last = last;
    sel.eew = sew;
    return sel;
  endfunction

  function automatic logic [5:0] count_ones32(input logic [31:0] bits);
    logic [2:0] nibble[8];
    for (int index = 0; index < 8; index++) begin
      nibble[index] = 3'(bits[4*index]) + 3'(bits[4*index+1]) + 3'(bits[4*index+2]) +
          3'(bits[4*index+3]);
    end
    return ((6'(nibble[0]) + 6'(nibble[1])) + (6'(nibble[2]) + 6'(nibble[3]))) +
        ((6'(nibble[4]) + 6'(nibble[5])) + (6'(nibble[6]) + 6'(nibble[7])));
  endfunction

  function automatic logic [8:0] count_ones256(input logic [GROUP_W-1:0] bits);
    logic [5:0] part[8];
    for (int index = 0; index < 8; index++) begin
      part[index] = count_ones32(bits[32*index+:32]);
    end
    return ((9'(part[0]) + 9'(part[1])) + (9'(part[2]) + 9'(part[3]))) +
        ((9'(part[4]) + 9'(part[5])) + (9'(part[6]) + 9'(part[7])));
  endfunction

  // Lowest set bit, in two levels of 16
  function automatic logic [7:0] first_one256(input logic [GROUP_W-1:0] bits);
    logic [15:0] chunk_any;
    logic [ 3:0] chunk;
    logic [15:0] chunk_bits;
    logic [ 3:0] offset;
    for (int index = 0; index < 16; index++) begin
      chunk_any[index] = |bits[16*index+:16];
    end
    chunk = '0;
    for (int index = 15; index >= 0; index--) begin
      if (chunk_any[index]) chunk = 4'(index);
    end
    chunk_bits = bits[16*chunk+:16];
    offset = '0;
    for (int index = 15; index >= 0; index--) begin
      if (chunk_bits[index]) offset = 4'(index);
    end
    return {chunk, offset};
  endfunction

  // Dispatch decode

  uop_t   disp_uop;
  entry_t disp_entry;
  logic   disp_fire;

  assign disp_uop = disp_i.uop;

  always_comb begin
    logic [ElemCountW-1:0] per_step;
    logic [VL_W:0] rounded_vl;
    logic [VL_W:0] end_step;

    disp_entry = '0;
    disp_entry.op = perm_op_e'(disp_uop.op);
    disp_entry.kind = kind_of(disp_entry.op);
    disp_entry.sew = disp_uop.sew;
    disp_entry.vm = disp_uop.vm;
    disp_entry.vl = disp_uop.vl;
    disp_entry.vd = disp_uop.vd;
    disp_entry.vs1 = disp_uop.vs1;
    disp_entry.vs2 = disp_uop.vs2;
    disp_entry.scalar = disp_uop.scalar;

    per_step = ElemCountW'(MAX_GROUP_ELEMS) >> disp_uop.sew;
    rounded_vl = (VL_W + 1)'(disp_uop.vl) + (VL_W + 1)'(per_step - 1'b1);
    end_step = rounded_vl >> elem_log(disp_uop.sew);

    unique case (disp_entry.kind)
      KIND_IOTA, KIND_ID: begin
        disp_entry.empty = (disp_uop.vl == '0);
        disp_entry.final_step = StepW'(end_step - 1'b1);
      end
      KIND_TO_SCALAR: begin
        disp_entry.empty = 1'b0;
        disp_entry.final_step = '0;
      end
      KIND_FROM_SCALAR: begin
        disp_entry.empty = (disp_uop.vl == '0);
        disp_entry.final_step = '0;
      end
      default: begin
        disp_entry.empty = (disp_uop.vl == '0);
        disp_entry.final_step = StepW'(disp_uop.vl > VL_W'(GROUP_W));
      end
    endcase
  end

  // Instruction table and dispatch order

  entry_t                           table_q          [NUM_SLOTS];
  logic   [          NUM_SLOTS-1:0] busy_q;
  logic   [          NUM_SLOTS-1:0] busy_d;

  logic                             order_push_ready;
  logic                             order_valid;
  logic   [             SLOT_W-1:0] order_slot;
  logic                             order_pop;
  logic   [$clog2(NUM_SLOTS+1)-1:0] order_count;

  assign disp_ready_o = order_push_ready;
  assign disp_fire = disp_valid_i && disp_ready_o;

  mvu_fifo #(
    .DEPTH (NUM_SLOTS),
    .data_t(logic [SLOT_W-1:0])
  ) u_order (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(disp_valid_i),
    .push_ready_o(order_push_ready),
    .push_data_i (disp_i.slot),
    .pop_valid_o (order_valid),
    .pop_ready_i (order_pop),
    .pop_data_o  (order_slot),
    .count_o     (order_count)
  );

  always_ff @(posedge clk_i) begin
    if (disp_fire) begin
      table_q[disp_i.slot] <= disp_entry;
    end
  end

  // Stepper and request register

  entry_t              head;
  logic                head_fresh_q;
  logic    [StepW-1:0] step_q;
  logic    [StepW-1:0] step;
  logic                step_final;
  logic                rq_load;
  logic                step_issue;
  logic                empty_retire;
  logic                rq_valid_q;
  op_req_t             rq_q;
  op_req_t             rq_d;
  logic                write_completes;

  always_comb begin
    logic [ELEM_IDX_W-1:0] step_base;
    logic [7:0] next_base;
    logic boundary;
    logic [GROUP_IDX_W-1:0] mask_step_group;
    logic [GROUP_IDX_W-1:0] elem_step_group;

    head = table_q[order_slot];
    step = head_fresh_q ? '0 : step_q;
    step_final = (step == head.final_step);

    rq_load = !rq_valid_q || rq_ready_i;
    step_issue = order_valid && !head.empty && rq_load;
    empty_retire = order_valid && head.empty && !write_completes;
    order_pop = (step_issue && step_final) || empty_retire;

    // Element ops step through destination groups, the rest through mask groups
    step_base = ELEM_IDX_W'(step) << elem_log(head.sew);
    next_base = step_base[7:0] + (8'd1 << elem_log(head.sew));
    boundary = (next_base == 8'd0);
    mask_step_group = GROUP_IDX_W'(step);
    elem_step_group = GROUP_IDX_W'(step_base >> MaskGroupLog);

    rq_d = '0;
    rq_d.slot = order_slot;
    rq_d.ctx[StepW-1:0] = step;
    rq_d.ctx[CtxFinal] = step_final;
    unique case (head.kind)
      KIND_LOGIC: begin
        rq_d.a = read_group({head.vs1, 1'b0} + mask_step_group, 1'b1, head.sew);
        rq_d.b = read_group({head.vs2, 1'b0} + mask_step_group, 1'b1, head.sew);
        rq_d.dst_valid = 1'b1;
        rq_d.dst_group = {head.vd, 1'b0} + mask_step_group;
      end
      KIND_COUNT, KIND_SET: begin
        rq_d.a = read_group({head.vs2, 1'b0} + mask_step_group, 1'b1, head.sew);
        if (!head.vm) rq_d.b = read_group(mask_step_group, 1'b1, head.sew);
        rq_d.dst_valid = (head.kind == KIND_SET);
        rq_d.dst_group = {head.vd, 1'b0} + mask_step_group;
      end
      KIND_IOTA, KIND_ID: begin
        if (head.kind == KIND_IOTA) begin
          rq_d.a = read_group({head.vs2, 1'b0} + elem_step_group, step_final || boundary,
                              head.sew);
        end
        rq_d.mask_valid = !head.vm;
        rq_d.mask_base = step_base;
        rq_d.mask_last = !head.vm && (step_final || boundary);
        rq_d.dst_valid = 1'b1;
        rq_d.dst_group = {head.vd, 1'b0} + GROUP_IDX_W'(step);
      end
      KIND_TO_SCALAR: begin
        rq_d.a = read_group({head.vs2, 1'b0}, 1'b1, head.sew);
      end
      default: begin
        rq_d.dst_valid = 1'b1;
        rq_d.dst_group = {head.vd, 1'b0};
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_fresh_q <= 1'b1;
      step_q <= '0;
      rq_valid_q <= 1'b0;
    end else begin
      if (order_pop) begin
        head_fresh_q <= 1'b1;
      end else if (step_issue) begin
        head_fresh_q <= 1'b0;
        step_q <= step + 1'b1;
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

  // Operand stage

  logic                   e_valid_q;
  logic [     SLOT_W-1:0] e_slot_q;
  logic [      StepW-1:0] e_step_q;
  logic                   e_final_q;
  logic [    GROUP_W-1:0] e_a_q;
  logic [    GROUP_W-1:0] e_b_q;
  logic [MASK_STEP_W-1:0] e_mask_q;
  logic                   e_to_w;
  logic                   w_free;

  assign e_to_w = e_valid_q && w_free;
  assign opnd_ready_o = !e_valid_q || e_to_w;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e_valid_q <= 1'b0;
    end else if (opnd_ready_o) begin
      e_valid_q <= opnd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (opnd_valid_i && opnd_ready_o) begin
      e_slot_q <= opnd_i.slot;
      e_step_q <= opnd_i.ctx[StepW-1:0];
      e_final_q <= opnd_i.ctx[CtxFinal];
      e_a_q <= opnd_i.a;
      e_b_q <= opnd_i.b;
      e_mask_q <= opnd_i.mask;
    end
  end

  // Running state across the steps of one instruction

  logic [    CountW-1:0] run_count_q;
  logic                  run_found_q;
  logic [ELEM_IDX_W-1:0] run_first_q;
  logic [    CountW-1:0] count_in;
  logic                  found_in;
  logic [ELEM_IDX_W-1:0] first_in;
  logic [    CountW-1:0] count_out;
  logic                  found_out;
  logic [ELEM_IDX_W-1:0] first_out;

  assign count_in = (e_step_q == '0) ? '0 : run_count_q;
  assign found_in = (e_step_q == '0) ? 1'b0 : run_found_q;
  assign first_in = (e_step_q == '0) ? '0 : run_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_count_q <= '0;
      run_found_q <= 1'b0;
      run_first_q <= '0;
    end else if (e_to_w) begin
      run_count_q <= count_out;
      run_found_q <= found_out;
      run_first_q <= first_out;
    end
  end

  // Mask group steps

  entry_t                 exec;
  logic   [  GROUP_W-1:0] body;
  logic   [  GROUP_W-1:0] active;
  logic   [  GROUP_W-1:0] source;
  logic   [  GROUP_W-1:0] logic_result;
  logic   [  GROUP_W-1:0] set_result;
  logic   [  GROUP_W-1:0] seen_through;
  logic   [          8:0] source_count;
  logic   [          7:0] source_first;

  assign exec = table_q[e_slot_q];

  always_comb begin
    logic [VL_W:0] step_bits;
    logic [VL_W:0] remaining;
    step_bits = (VL_W + 1)'(e_step_q) << MaskGroupLog;
    remaining = (VL_W + 1)'(exec.vl) - step_bits;
    for (int index = 0; index < GROUP_W; index++) begin
      body[index] = (VL_W + 1)'(index) < remaining;
    end
  end

  assign active = exec.vm ? '1 : e_b_q;
  assign source = e_a_q & active & body;

  always_comb begin
    unique case (exec.op)
      PERM_MAND: logic_result = e_b_q & e_a_q;
      PERM_MNAND: logic_result = ~(e_b_q & e_a_q);
      PERM_MANDN: logic_result = e_b_q & ~e_a_q;
      PERM_MXOR: logic_result = e_b_q ^ e_a_q;
      PERM_MOR: logic_result = e_b_q | e_a_q;
      PERM_MNOR: logic_result = ~(e_b_q | e_a_q);
      PERM_MORN: logic_result = e_b_q | ~e_a_q;
      default: logic_result = ~(e_b_q ^ e_a_q);
    endcase
  end

  // Set bits at or below each position, in log steps
  always_comb begin
    seen_through = source;
    for (int shift = 1; shift < GROUP_W; shift = shift * 2) begin
      seen_through = seen_through | (seen_through << shift);
    end
  end

  always_comb begin
    logic [GROUP_W-1:0] seen_before;
    seen_before = {seen_through[GROUP_W-2:0], 1'b0} | {GROUP_W{found_in}};
    unique case (exec.op)
      PERM_MSBF: set_result = ~(seen_through | {GROUP_W{found_in}});
      PERM_MSIF: set_result = ~seen_before;
      default: set_result = source & ~seen_before;
    endcase
  end

  assign source_count = count_ones256(source);
  assign source_first = first_one256(source);

  // Destination group steps of viota and vid

  logic [ElemCountW-1:0] elem_count;
  logic [ELEM_IDX_W-1:0] elem_base;
  logic [MASK_STEP_W-1:0] elem_active;
  logic [MASK_STEP_W-1:0] iota_bits;
  logic [CountW-1:0] elem_value[MASK_STEP_W];
  logic [GROUP_W-1:0] elem_data;
  logic [GROUP_BYTES-1:0] elem_be;

  always_comb begin
    logic [ELEM_IDX_W:0] remaining;
    logic [ElemCountW-1:0] upper;
    elem_count = ElemCountW'(MAX_GROUP_ELEMS) >> exec.sew;
    elem_base = ELEM_IDX_W'(e_step_q) << elem_log(exec.sew);
    remaining = (ELEM_IDX_W + 1)'(exec.vl) - (ELEM_IDX_W + 1)'(elem_base);
    upper = (remaining >= (ELEM_IDX_W + 1)'(elem_count)) ? elem_count : ElemCountW'(remaining);
    for (int elem = 0; elem < MASK_STEP_W; elem++) begin
      elem_active[elem] = (ElemCountW'(elem) < upper) && (exec.vm || e_mask_q[elem]);
    end
  end

  // vs2 bits of this step's elements; a step starts on a multiple of 4
  assign iota_bits = MASK_STEP_W'(e_a_q >> {elem_base[7:2], 2'b00}) & elem_active;

  // Set bits below each element, as a parallel prefix sum
  always_comb begin
    logic [5:0] level[MASK_STEP_W];
    logic [5:0] next[MASK_STEP_W];
    for (int elem = 0; elem < MASK_STEP_W; elem++) begin
      level[elem] = 6'(iota_bits[elem]);
    end
    for (int shift = 1; shift < MASK_STEP_W; shift = shift * 2) begin
      for (int elem = 0; elem < MASK_STEP_W; elem++) begin
        next[elem] = (elem >= shift) ? level[elem] + level[elem-shift] : level[elem];
      end
      level = next;
    end
    for (int elem = 0; elem < MASK_STEP_W; elem++) begin
      if (exec.kind == KIND_IOTA) begin
        elem_value[elem] = count_in + ((elem == 0) ? '0 : CountW'(level[elem-1]));
      end else begin
        elem_value[elem] = CountW'(elem_base) + CountW'(elem);
      end
    end
  end

  always_comb begin
    elem_data = '0;
    for (int elem = 0; elem < MASK_STEP_W; elem++) begin
      unique case (exec.sew)
        SEW_8: elem_data[8*elem+:8] = elem_value[elem][7:0];
        SEW_16: if (elem < 16) elem_data[16*elem+:16] = 16'(elem_value[elem]);
        SEW_32: if (elem < 8) elem_data[32*elem+:32] = 32'(elem_value[elem]);
        default: if (elem < 4) elem_data[64*elem+:64] = 64'(elem_value[elem]);
      endcase
    end
    for (int byte_index = 0; byte_index < GROUP_BYTES; byte_index++) begin
      unique case (exec.sew)
        SEW_8: elem_be[byte_index] = elem_active[byte_index];
        SEW_16: elem_be[byte_index] = elem_active[byte_index/2];
        SEW_32: elem_be[byte_index] = elem_active[byte_index/4];
        default: elem_be[byte_index] = elem_active[byte_index/8];
      endcase
    end
  end

  // Scalar moves

  logic [XLEN-1:0] element_zero;
  logic [XLEN-1:0] scalar_group;
  logic [GROUP_BYTES-1:0] scalar_be;

  always_comb begin
    unique case (exec.sew)
      SEW_8: begin
        element_zero = (exec.op == PERM_FMV_F_S) ? {{56{1'b1}}, e_a_q[7:0]} :
            {{56{e_a_q[7]}}, e_a_q[7:0]};
        scalar_be = GROUP_BYTES'(8'h01);
      end
      SEW_16: begin
        element_zero = (exec.op == PERM_FMV_F_S) ? {{48{1'b1}}, e_a_q[15:0]} :
            {{48{e_a_q[15]}}, e_a_q[15:0]};
        scalar_be = GROUP_BYTES'(8'h03);
      end
      SEW_32: begin
        element_zero = (exec.op == PERM_FMV_F_S) ? {{32{1'b1}}, e_a_q[31:0]} :
            {{32{e_a_q[31]}}, e_a_q[31:0]};
        scalar_be = GROUP_BYTES'(8'h0f);
      end
      default: begin
        element_zero = e_a_q[63:0];
        scalar_be = GROUP_BYTES'(8'hff);
      end
    endcase
    scalar_group = exec.scalar;
  end

  // Step result

  logic                   s_write;
  logic [GROUP_IDX_W-1:0] s_group;
  logic [    GROUP_W-1:0] s_data;
  logic [    GROUP_W-1:0] s_enable;
  logic [       XLEN-1:0] s_scalar;

  always_comb begin
    count_out = count_in;
    found_out = found_in;
    first_out = first_in;
    s_write = 1'b1;
    s_group = {exec.vd, 1'b0} + GROUP_IDX_W'(e_step_q);
    s_data = '0;
    s_enable = '0;
    s_scalar = '0;

    unique case (exec.kind)
      KIND_LOGIC: begin
        s_data = logic_result;
        s_enable = body;
      end
      KIND_SET: begin
        s_data = set_result;
        s_enable = body & active;
        found_out = found_in || (source != '0);
      end
      KIND_COUNT: begin
        s_write = 1'b0;
        count_out = count_in + CountW'(source_count);
        found_out = found_in || (source != '0);
        if (!found_in) first_out = {e_step_q[0], source_first};
        if (exec.op == PERM_CPOP) s_scalar = XLEN'(count_out);
        else s_scalar = found_out ? XLEN'(first_out) : '1;
      end
      KIND_IOTA, KIND_ID: begin
        s_data = elem_data;
        for (int byte_index = 0; byte_index < GROUP_BYTES; byte_index++) begin
          s_enable[8*byte_index+:8] = {8{elem_be[byte_index]}};
        end
        count_out = count_in + CountW'(count_ones32(iota_bits));
      end
      KIND_TO_SCALAR: begin
        s_write  = 1'b0;
        s_scalar = element_zero;
      end
      default: begin
        s_data = GROUP_W'(scalar_group);
        for (int byte_index = 0; byte_index < GROUP_BYTES; byte_index++) begin
          s_enable[8*byte_index+:8] = {8{scalar_be[byte_index]}};
        end
      end
    endcase
  end

  // Write stage. A group whose enables split bytes goes out as one full
  // write of its whole bytes followed by a mask run for each 32-bit window
  // holding a split byte. Every group gets at least one write, the last one
  // marked, so the scoreboard sees it written.

  logic                      s_full;
  logic [   GROUP_BYTES-1:0] s_be;
  logic [    NumWindows-1:0] s_windows;

  always_comb begin
    logic [GROUP_BYTES-1:0] split;
    for (int byte_index = 0; byte_index < GROUP_BYTES; byte_index++) begin
      s_be[byte_index] = &s_enable[8*byte_index+:8];
      split[byte_index] = (s_enable[8*byte_index+:8] != '0) && !s_be[byte_index];
    end
    for (int window = 0; window < NumWindows; window++) begin
      s_windows[window] = |split[4*window+:4];
    end
    s_full = (s_be != '0) || (s_windows == '0);
  end

  logic                         w_valid_q;
  logic                         w_write_q;
  logic                         w_final_q;
  logic    [      SLOT_W-1:0]   w_slot_q;
  logic    [ GROUP_IDX_W-1:0]   w_group_q;
  logic    [     GROUP_W-1:0]   w_data_q;
  logic    [     GROUP_W-1:0]   w_enable_q;
  logic    [ GROUP_BYTES-1:0]   w_be_q;
  logic                         w_full_q;
  logic    [  NumWindows-1:0]   w_windows_q;
  logic    [        XLEN-1:0]   w_scalar_q;
  logic    [  WindowIdxW-1:0]   w_window;
  logic                         w_more;
  logic                         w_fire;
  logic                         w_drain;
  wr_req_t                      w_req;

  always_comb begin
    w_window = '0;
    for (int window = NumWindows - 1; window >= 0; window--) begin
      if (w_windows_q[window]) w_window = WindowIdxW'(window);
    end
    w_more = w_full_q ? (w_windows_q != '0) : ((w_windows_q & (w_windows_q - 1'b1)) != '0);

    w_req = '0;
    w_req.slot = w_slot_q;
    w_req.group = w_group_q;
    w_req.last = !w_more;
    if (w_full_q) begin
      w_req.kind = WR_FULL;
      w_req.data = w_data_q;
      w_req.be = w_be_q;
    end else begin
      w_req.kind = WR_MASK;
      w_req.bit_offset = {w_window, 5'd0};
      w_req.data[WindowW-1:0] = w_data_q[WindowW*w_window+:WindowW];
      w_req.be[WindowW-1:0] = w_enable_q[WindowW*w_window+:WindowW];
    end
  end

  assign wr_valid_o = w_valid_q && w_write_q;
  assign wr_o = w_req;
  assign w_fire = wr_valid_o && wr_ready_i;
  assign w_drain = w_valid_q && (!w_write_q || (wr_ready_i && !w_more));
  assign w_free = !w_valid_q || w_drain;
  assign write_completes = w_drain && w_final_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_write_q <= 1'b0;
      w_final_q <= 1'b0;
      w_full_q <= 1'b0;
      w_windows_q <= '0;
    end else if (w_free) begin
      w_valid_q <= e_to_w;
      w_write_q <= e_to_w && s_write;
      w_final_q <= e_to_w && e_final_q;
      w_full_q <= s_full;
      w_windows_q <= s_windows;
    end else if (w_fire) begin
      if (w_full_q) w_full_q <= 1'b0;
      else w_windows_q[w_window] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (e_to_w) begin
      w_slot_q <= e_slot_q;
      w_group_q <= s_group;
      w_data_q <= s_data;
      w_enable_q <= s_enable;
      w_be_q <= s_be;
      w_scalar_q <= s_scalar;
    end
  end

  // Completion

  logic              cpl_valid_q;
  logic [SLOT_W-1:0] cpl_slot_q;
  logic [  XLEN-1:0] cpl_scalar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q  <= 1'b0;
      cpl_slot_q   <= '0;
      cpl_scalar_q <= '0;
    end else begin
      cpl_valid_q <= write_completes || empty_retire;
      if (write_completes) begin
        cpl_slot_q   <= w_slot_q;
        cpl_scalar_q <= w_scalar_q;
      end else if (empty_retire) begin
        // vl 0: no set bit to count and none to find
        cpl_slot_q   <= order_slot;
        cpl_scalar_q <= (head.op == PERM_FIRST) ? '1 : '0;
      end
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = '{slot: cpl_slot_q, scalar: cpl_scalar_q, default: '0};

  // Slot occupancy, which is also the idle state
  always_comb begin
    busy_d = busy_q;
    if (cpl_valid_q) begin
      busy_d[cpl_slot_q] = 1'b0;
    end
    if (disp_fire) begin
      busy_d[disp_i.slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_d;
    end
  end

  assign idle_o = (busy_q == '0);

  // Decode fields this engine does not use, and entry fields a stage does not read
  logic unused_fields;
  assign unused_fields = ^{head, exec, disp_uop.unit, disp_uop.lmul, disp_uop.eew_d,
                           disp_uop.eew_a, disp_uop.eew_b, disp_uop.mask_dst, disp_uop.vstart,
                           disp_uop.vta, disp_uop.vma, disp_uop.src_a, disp_uop.rs2,
                           disp_uop.frm, disp_uop.vxrm, disp_uop.mem, disp_uop.rd_groups,
                           disp_uop.wr_groups, opnd_i.c, opnd_i.ctx[CTX_W-1:CtxFinal+1],
                           order_count};

  // Checks

  `MVU_ASSERT_INIT(CtxFits, CtxFinal < CTX_W)
  `MVU_ASSERT_KNOWN(DispValidKnown, disp_valid_i, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(RqValidKnown, rq_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(WrValidKnown, wr_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(CplValidKnown, cpl_valid_o, clk_i, rst_ni)
  `MVU_ASSERT(DispIsMask,
              disp_valid_i |-> disp_uop.unit == UNIT_PERM &&
                  disp_uop.op >= OP_W'(PERM_MAND) && disp_uop.op <= OP_W'(PERM_FMV_S_F),
              clk_i, rst_ni)
  `MVU_ASSERT(DispNoVstart, disp_valid_i |-> disp_uop.vstart == '0, clk_i, rst_ni)
  `MVU_ASSERT(DispSlotFree,
              disp_fire |-> !busy_q[disp_i.slot] || (cpl_valid_q && cpl_slot_q == disp_i.slot),
              clk_i, rst_ni)
  `MVU_ASSERT(DispMaskDstAgrees,
              disp_valid_i |-> disp_uop.mask_dst == (disp_entry.kind inside {KIND_LOGIC, KIND_SET}),
              clk_i, rst_ni)
  `MVU_ASSERT(DispMaskGroupsFit,
              disp_valid_i && disp_entry.kind inside {KIND_LOGIC, KIND_COUNT, KIND_SET} |->
                  disp_uop.vl <= VL_W'(GROUP_W * GROUPS_PER_REG),
              clk_i, rst_ni)
  `MVU_ASSERT(DispStepsFit,
              disp_valid_i && !disp_entry.empty |->
                  32'(disp_entry.final_step) < GROUPS_PER_REG * 8,
              clk_i, rst_ni)

  `MVU_ASSERT_STABLE(RqStable, rq_valid_o, rq_ready_i, rq_o, clk_i, rst_ni)
  `MVU_ASSERT_STABLE(WrStable, wr_valid_o, wr_ready_i, wr_o, clk_i, rst_ni)
  `MVU_ASSERT(RqSlotBusy, rq_valid_o |-> busy_q[rq_o.slot], clk_i, rst_ni)
  `MVU_ASSERT(OpndSlotBusy, opnd_valid_i |-> busy_q[opnd_i.slot], clk_i, rst_ni)
  `MVU_ASSERT(WrSlotBusy, wr_valid_o |-> busy_q[wr_o.slot], clk_i, rst_ni)
  `MVU_ASSERT(CplSlotBusy, cpl_valid_o |-> busy_q[cpl_o.slot], clk_i, rst_ni)
  `MVU_ASSERT(OrderWithinBusy, 32'(order_count) <= $countones(busy_q), clk_i, rst_ni)
  `MVU_ASSERT(WriteHasEnables, wr_valid_o |-> wr_o.be != '0 || wr_o.last, clk_i, rst_ni)
  `MVU_ASSERT(StepInRange, order_valid && !head.empty |-> step <= head.final_step, clk_i, rst_ni)
  `MVU_ASSERT(PiecePending, w_valid_q && w_write_q |-> w_full_q || w_windows_q != '0, clk_i,
              rst_ni)
  `MVU_ASSERT(IdleQuiet, idle_o |-> !rq_valid_o && !e_valid_q && !w_valid_q && !cpl_valid_o, clk_i,
              rst_ni)

endmodule
