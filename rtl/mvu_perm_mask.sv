// Mask engine of the permutation unit for mask logic, vcpop, vfirst, vmsbf,
// vmsif, vmsof, viota, vid and the scalar moves. A stepper walks each
// instruction in order with one operand request per mask group (256 mask
// bits), or per destination group for viota and vid. Each beat is computed
// into a single write register, and a group whose enables split bytes leaves
// as a byte-enabled full write followed by 32-bit mask runs.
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

    // Nothing held or outstanding
    output logic idle_o
);

  // viota and vid at LMUL 8 take 16 steps
  localparam int unsigned StepW = 4;
  localparam int unsigned CtxFinal = StepW;
  localparam int unsigned CtxLimit = CtxFinal + 1;
  localparam int unsigned LimitW = $clog2(GROUP_W) + 1;
  localparam int unsigned ElemLogMax = $clog2(MAX_GROUP_ELEMS);
  localparam int unsigned ElemCountW = ElemLogMax + 1;
  localparam int unsigned MaskGroupLog = $clog2(GROUP_W);
  localparam int unsigned WindowW = 32;
  localparam int unsigned NumWindows = GROUP_W / WindowW;
  localparam int unsigned WindowIdxW = $clog2(NumWindows);
  localparam int unsigned CountW = VL_W;
  localparam int unsigned StepsW = 6;
  localparam int unsigned BeatSlots = 16;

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

  // Log2 of elements per group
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

  // Instruction table and dispatch order. The x or f operand of vmv.s.x and
  // vfmv.s.f has one register, so dispatch waits while one is held.

  entry_t                           table_q          [NUM_SLOTS];
  logic   [          NUM_SLOTS-1:0] busy_q;
  logic   [          NUM_SLOTS-1:0] busy_d;
  logic   [               XLEN-1:0] scalar_q;
  logic                             scalar_held_q;
  logic                             scalar_taken;

  logic                             order_push_ready;
  logic                             order_valid;
  logic   [             SLOT_W-1:0] order_slot;
  logic                             order_pop;
  logic   [$clog2(NUM_SLOTS+1)-1:0] order_count;

  assign disp_ready_o = order_push_ready && !scalar_held_q;
  assign disp_fire = disp_valid_i && disp_ready_o;

  mvu_fifo #(
      .DEPTH (NUM_SLOTS),
      .data_t(logic [SLOT_W-1:0])
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(disp_fire),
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
    if (disp_fire && disp_entry.kind == KIND_FROM_SCALAR) begin
      scalar_q <= disp_uop.scalar;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scalar_held_q <= 1'b0;
    end else if (disp_fire && disp_entry.kind == KIND_FROM_SCALAR && !disp_entry.empty) begin
      scalar_held_q <= 1'b1;
    end else if (scalar_taken) begin
      scalar_held_q <= 1'b0;
    end
  end

  // Stepper and request register

  entry_t               head;
  logic                 head_fresh_q;
  logic    [ StepW-1:0] step_q;
  logic    [ StepW-1:0] step;
  logic                 step_final;
  logic                 rq_load;
  logic                 step_issue;
  logic                 empty_retire;
  logic                 rq_valid_q;
  op_req_t              rq_q;
  op_req_t              rq_d;
  logic                 write_completes;
  logic                 beat_slots_ready;
  logic    [StepsW-1:0] steps_out_q;

  always_comb begin
    logic [ELEM_IDX_W-1:0] step_base;
    logic [7:0] next_base;
    logic boundary;
    logic [GROUP_IDX_W-1:0] mask_step_group;
    logic [GROUP_IDX_W-1:0] elem_step_group;
    logic [ElemCountW-1:0] elem_count;
    logic [VL_W:0] group_start;
    logic [LimitW-1:0] limit;

    head = table_q[order_slot];
    step = head_fresh_q ? '0 : step_q;
    step_final = (step == head.final_step);

    rq_load = !rq_valid_q || rq_ready_i;
    step_issue = order_valid && !head.empty && rq_load && beat_slots_ready;
    empty_retire = order_valid && head.empty && (steps_out_q == '0) && wr_ready_i;
    order_pop = (step_issue && step_final) || empty_retire;

    // Element ops step by destination group
    step_base = ELEM_IDX_W'(step) << elem_log(head.sew);
    next_base = step_base[7:0] + (8'd1 << elem_log(head.sew));
    boundary = (next_base == 8'd0);
    mask_step_group = GROUP_IDX_W'(step);
    elem_step_group = GROUP_IDX_W'(step_base >> MaskGroupLog);

    // Step limit. It travels in ctx to keep vl off the beat's path.
    elem_count = ElemCountW'(MAX_GROUP_ELEMS) >> head.sew;
    group_start = (VL_W + 1)'(step) << MaskGroupLog;
    if (head.kind inside {KIND_IOTA, KIND_ID}) begin
      if ((VL_W + 1)'(head.vl) <= (VL_W + 1)'(step_base)) begin
        limit = '0;
      end else if ((VL_W + 1)'(head.vl) - (VL_W + 1)'(step_base) >= (VL_W + 1)'(elem_count)) begin
        limit = LimitW'(elem_count);
      end else begin
        limit = LimitW'((VL_W + 1)'(head.vl) - (VL_W + 1)'(step_base));
      end
    end else begin
      if ((VL_W + 1)'(head.vl) <= group_start) begin
        limit = '0;
      end else if ((VL_W + 1)'(head.vl) - group_start >= (VL_W + 1)'(GROUP_W)) begin
        limit = LimitW'(GROUP_W);
      end else begin
        limit = LimitW'((VL_W + 1)'(head.vl) - group_start);
      end
    end

    rq_d = '0;
    rq_d.slot = order_slot;
    rq_d.ctx[StepW-1:0] = step;
    rq_d.ctx[CtxFinal] = step_final;
    rq_d.ctx[CtxLimit+:LimitW] = limit;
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
          rq_d.a = read_group({head.vs2, 1'b0} + elem_step_group, step_final || boundary, head.sew);
        end
        rq_d.mask_valid = !head.vm;
        rq_d.mask_base  = step_base;
        rq_d.mask_last  = !head.vm && (step_final || boundary);
        rq_d.dst_valid  = 1'b1;
        rq_d.dst_group  = {head.vd, 1'b0} + GROUP_IDX_W'(step);
      end
      KIND_TO_SCALAR: begin
        rq_d.a = read_group({head.vs2, 1'b0}, 1'b1, head.sew);
      end
      default: begin
        rq_d.dst_valid = 1'b1;
        rq_d.dst_group = {head.vd, 1'b0};
      end
    endcase

    rq_d = hold_mask_groups(rq_d);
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

  // Operand beats

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    perm_op_e          op;
    vsew_e             sew;
    logic              vm;
    logic [VREG_W-1:0] vd;
  } beat_t;

  beat_t                              beat_q;
  beat_t                              beat_push;
  beat_t                              beat_queued;
  logic                               beat_valid_q;
  logic                               beat_queued_valid;
  logic                               beat_direct;
  logic     [$clog2(BeatSlots+1)-1:0] beat_queued_count;
  logic                               beat_first;
  logic                               beat_take;
  logic                               w_free;

  logic                               op_valid;
  perm_op_e                           op_op;
  vsew_e                              op_sew;
  logic                               op_vm;
  logic     [             VREG_W-1:0] op_vd;
  logic     [             SLOT_W-1:0] op_slot;
  logic     [              StepW-1:0] op_step;
  logic                               op_final;
  logic     [             LimitW-1:0] op_limit;
  logic     [            GROUP_W-1:0] op_a;
  logic     [            GROUP_W-1:0] op_b;
  logic     [        MASK_STEP_W-1:0] op_mask;
  logic                               op_advance;

  logic     [             CountW-1:0] run_count_q;
  logic                               run_found_q;
  logic     [         ELEM_IDX_W-1:0] run_first_q;
  logic     [             CountW-1:0] count_out;
  logic                               found_out;
  logic     [         ELEM_IDX_W-1:0] first_out;
  logic     [                    8:0] part_out;

  logic                               s_write;
  logic     [            GROUP_W-1:0] s_payload;
  logic     [                    8:0] s_edge;
  logic     [        GROUP_BYTES-1:0] s_be;
  logic     [         NumWindows-1:0] s_windows;
  logic                               s_full;

  // Beat fields of every issued step, queued behind a head register, because
  // opnd_i.slot arrives late and a table read behind the queue's head pointer
  // missed 400 MHz in the whole-design synthesis. The fields are fixed for the
  // life of an instruction, so they are taken from the table at step issue.
  assign beat_push = '{slot: order_slot, op: head.op, sew: head.sew, vm: head.vm, vd: head.vd};
  assign beat_direct = !beat_valid_q || (beat_take && !beat_queued_valid);

  mvu_fifo #(
      .DEPTH (BeatSlots),
      .data_t(beat_t)
  ) u_beat_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(step_issue && !beat_direct),
      .push_ready_o(beat_slots_ready),
      .push_data_i (beat_push),
      .pop_valid_o (beat_queued_valid),
      .pop_ready_i (beat_take),
      .pop_data_o  (beat_queued),
      .count_o     (beat_queued_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (beat_take) begin
      beat_valid_q <= beat_queued_valid || step_issue;
    end else if (step_issue) begin
      beat_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take && beat_queued_valid) begin
      beat_q <= beat_queued;
    end else if (step_issue && beat_direct) begin
      beat_q <= beat_push;
    end
  end

  // The beat stays in the operand head register of mvu_perm until its step
  // moves to the write stage, so the engine reads it from its input and keeps
  // no copy.
  assign op_valid = opnd_valid_i;
  assign op_advance = op_valid && w_free;
  assign opnd_ready_o = w_free;
  assign beat_take = op_advance;

  assign op_op = beat_q.op;
  assign op_sew = beat_q.sew;
  assign op_vm = beat_q.vm;
  assign op_vd = beat_q.vd;
  assign op_slot = opnd_i.slot;
  assign op_step = opnd_i.ctx[StepW-1:0];
  assign op_final = opnd_i.ctx[CtxFinal];
  assign op_limit = opnd_i.ctx[CtxLimit+:LimitW];
  assign op_a = opnd_i.a;
  assign op_b = opnd_i.b;
  assign op_mask = opnd_i.mask;

  // The next vmv.s.x or vfmv.s.f may be dispatched only after this scalar is
  // read, which happens when its beat leaves the operand register
  assign scalar_taken = op_advance && op_op inside {PERM_MV_S_X, PERM_FMV_S_F};
  assign beat_first = (op_step == '0);

  mvu_perm_mask_step #(
      .StepW (StepW),
      .CountW(CountW)
  ) u_step (
      .op_i     (op_op),
      .sew_i    (op_sew),
      .vm_i     (op_vm),
      .limit_i  (op_limit),
      .step_i   (op_step),
      .a_i      (op_a),
      .b_i      (op_b),
      .mask_i   (op_mask),
      .scalar_i (scalar_q),
      .count_i  (beat_first ? '0 : run_count_q),
      .found_i  (beat_first ? 1'b0 : run_found_q),
      .first_i  (beat_first ? '0 : run_first_q),
      .count_o  (count_out),
      .found_o  (found_out),
      .first_o  (first_out),
      .part_o   (part_out),
      .write_o  (s_write),
      .payload_o(s_payload),
      .edge_o   (s_edge),
      .be_o     (s_be),
      .windows_o(s_windows),
      .full_o   (s_full)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_count_q <= '0;
      run_found_q <= 1'b0;
      run_first_q <= '0;
    end else if (op_advance) begin
      run_count_q <= count_out;
      run_found_q <= found_out;
      run_first_q <= first_out;
    end
  end

  // Write stage. Every group gets at least one write marked last, so the
  // scoreboard sees it written.

  logic                       w_valid_q;
  logic                       w_write_q;
  logic                       w_final_q;
  logic                       w_first_q;
  logic     [            8:0] w_part_q;
  perm_op_e                   w_op_q;
  logic     [     SLOT_W-1:0] w_slot_q;
  logic     [GROUP_IDX_W-1:0] w_group_q;
  logic     [    GROUP_W-1:0] w_payload_q;
  logic     [            8:0] w_edge_q;
  logic     [GROUP_BYTES-1:0] w_be_q;
  logic                       w_full_q;
  logic     [ NumWindows-1:0] w_windows_q;
  logic     [    GROUP_W-1:0] w_below;
  logic     [    GROUP_W-1:0] w_at;
  logic     [    GROUP_W-1:0] w_data;
  logic     [ WindowIdxW-1:0] w_window;
  logic                       w_more;
  logic                       w_fire;
  logic                       w_drain;
  wr_req_t                    w_req;

  // Bits up to the edge
  always_comb begin
    logic [15:0] chunk_below;
    logic [15:0] chunk_at;
    logic [15:0] bit_below;
    logic [15:0] bit_at;
    for (int index = 0; index < 16; index++) begin
      chunk_below[index] = 5'(index) < w_edge_q[8:4];
      chunk_at[index] = 5'(index) == w_edge_q[8:4];
      bit_below[index] = 4'(index) < w_edge_q[3:0];
      bit_at[index] = 4'(index) == w_edge_q[3:0];
    end
    for (int index = 0; index < GROUP_W; index++) begin
      w_below[index] = chunk_below[index/16] || (chunk_at[index/16] && bit_below[index%16]);
      w_at[index] = chunk_at[index/16] && bit_at[index%16];
    end
  end

  // Edge to data and enables
  logic w_logic;
  logic w_set_at;

  assign w_logic  = w_op_q inside {[PERM_MAND : PERM_MXNOR]};
  assign w_set_at = (w_op_q == PERM_MSOF);

  always_comb begin
    w_data = w_payload_q;
    if (w_op_q inside {PERM_MSBF, PERM_MSIF}) w_data = w_below;
    if (w_set_at) w_data = w_at;
  end

  always_comb begin
    w_window = '0;
    for (int window = NumWindows - 1; window >= 0; window--) begin
      if (w_windows_q[window]) w_window = WindowIdxW'(window);
    end
    w_more = w_full_q ? (w_windows_q != '0) : ((w_windows_q & (w_windows_q - 1'b1)) != '0);
  end

  // A mask run rebuilds the edge bits of its own window only, which is far
  // smaller than selecting from the decoded group
  logic [WindowW-1:0] run_payload;
  logic [WindowW-1:0] run_below;
  logic [WindowW-1:0] run_at;
  logic [WindowW-1:0] run_data;
  logic [WindowW-1:0] run_enable;

  always_comb begin
    logic window_below;
    logic window_at;
    run_payload = '0;
    for (int window = 0; window < NumWindows; window++) begin
      if (w_window == WindowIdxW'(window)) run_payload = w_payload_q[WindowW*window+:WindowW];
    end
    window_below = 4'(w_window) < w_edge_q[8:5];
    window_at = 4'(w_window) == w_edge_q[8:5];
    for (int index = 0; index < WindowW; index++) begin
      run_below[index] = window_below || (window_at && 5'(index) < w_edge_q[4:0]);
      run_at[index] = window_at && 5'(index) == w_edge_q[4:0];
    end
    run_data   = w_logic ? run_payload : w_set_at ? run_at : run_below;
    run_enable = w_logic ? run_below : run_payload;
  end

  always_comb begin
    w_req = '0;
    w_req.slot = w_slot_q;
    w_req.group = w_group_q;
    w_req.last = !w_more;
    if (w_full_q) begin
      w_req.kind = WR_FULL;
      w_req.data = w_data;
      w_req.be   = w_be_q;
    end else begin
      w_req.kind = WR_MASK;
      w_req.bit_offset = {w_window, 5'd0};
      w_req.data[WindowW-1:0] = run_data;
      w_req.be[WindowW-1:0] = run_enable;
    end
  end

  assign wr_valid_o = w_valid_q && w_write_q;
  assign wr_o = w_req;
  assign w_fire = wr_valid_o && wr_ready_i;
  // A step that writes nothing also waits for wr_ready, so a completion is
  // decided only in a cycle where the write register can move
  assign w_drain = w_valid_q && wr_ready_i && (!w_write_q || !w_more);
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
      w_valid_q <= op_advance;
      w_write_q <= op_advance && s_write;
      w_final_q <= op_advance && op_final;
      w_full_q <= s_full;
      w_windows_q <= s_windows;
    end else if (w_fire) begin
      if (w_full_q) w_full_q <= 1'b0;
      else w_windows_q[w_window] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_advance) begin
      w_op_q <= op_op;
      w_first_q <= beat_first;
      w_part_q <= part_out;
      w_slot_q <= op_slot;
      w_group_q <= {op_vd, 1'b0} + GROUP_IDX_W'(op_step);
      w_payload_q <= s_payload;
      w_edge_q <= s_edge;
      w_be_q <= s_be;
    end
  end

  // Steps issued and not yet drained. A vl 0 instruction completes only when
  // none is left, so completions stay in program order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steps_out_q <= '0;
    end else begin
      steps_out_q <= steps_out_q + StepsW'(step_issue) - StepsW'(w_drain);
    end
  end

  // vcpop steps are summed here rather than beside the popcount, because the
  // 256-bit count and a 13-bit add in one cycle missed timing after routing
  logic [CountW-1:0] cpop_total_q;
  logic [CountW-1:0] cpop_total;

  assign cpop_total = (w_first_q ? '0 : cpop_total_q) + CountW'(w_part_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpop_total_q <= '0;
    end else if (w_drain && w_op_q == PERM_CPOP) begin
      cpop_total_q <= cpop_total;
    end
  end

  // Completion

  logic w_scalar;

  assign w_scalar = w_op_q inside {PERM_CPOP, PERM_FIRST, PERM_MV_X_S, PERM_FMV_F_S};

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
        if (!w_scalar) cpl_scalar_q <= '0;
        else if (w_op_q == PERM_CPOP) cpl_scalar_q <= XLEN'(cpop_total);
        else cpl_scalar_q <= w_payload_q[XLEN-1:0];
      end else if (empty_retire) begin
        // vl 0 results
        cpl_slot_q   <= order_slot;
        cpl_scalar_q <= (head.op == PERM_FIRST) ? '1 : '0;
      end
    end
  end

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = '{slot: cpl_slot_q, scalar: cpl_scalar_q, default: '0};

  // Slot occupancy and idle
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

  // Unused decode and entry fields
  logic unused_fields;
  assign unused_fields = ^{head, beat_q.slot, disp_uop.unit, disp_uop.lmul, disp_uop.eew_d,
                           disp_uop.eew_a, disp_uop.eew_b, disp_uop.mask_dst, disp_uop.vstart,
                           disp_uop.vta, disp_uop.vma, disp_uop.src_a, disp_uop.rs2,
                           disp_uop.frm, disp_uop.vxrm, disp_uop.mem, disp_uop.rd_groups,
                           disp_uop.rd_hold,
                           disp_uop.wr_groups, opnd_i.c, opnd_i.ctx[CTX_W-1:CtxLimit+LimitW],
                           order_count, beat_queued_count};

  // Checks

  `MVU_ASSERT_INIT(CtxFits, CtxLimit + LimitW <= CTX_W)
  `MVU_ASSERT_KNOWN(DispValidKnown, disp_valid_i, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(RqValidKnown, rq_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(WrValidKnown, wr_valid_o, clk_i, rst_ni)
  `MVU_ASSERT_KNOWN(CplValidKnown, cpl_valid_o, clk_i, rst_ni)
  `MVU_ASSERT(
      DispIsMask,
      disp_valid_i |-> disp_uop.unit == UNIT_PERM && disp_uop.op >= OP_W'(PERM_MAND) && disp_uop.op <= OP_W'(PERM_FMV_S_F),
      clk_i, rst_ni)
  `MVU_ASSERT(DispNoVstart, disp_valid_i |-> disp_uop.vstart == '0, clk_i, rst_ni)
  `MVU_ASSERT(DispSlotFree,
              disp_fire |-> !busy_q[disp_i.slot] || (cpl_valid_q && cpl_slot_q == disp_i.slot),
              clk_i, rst_ni)
  `MVU_ASSERT(DispMaskDstAgrees,
              disp_valid_i |-> disp_uop.mask_dst == (disp_entry.kind inside {KIND_LOGIC, KIND_SET}),
              clk_i, rst_ni)
  `MVU_ASSERT(
      DispMaskGroupsFit,
      disp_valid_i && disp_entry.kind inside {KIND_LOGIC, KIND_COUNT, KIND_SET} |-> disp_uop.vl <= VL_W'(GROUP_W * GROUPS_PER_REG),
      clk_i, rst_ni)
  `MVU_ASSERT(DispStepsFit,
              disp_valid_i && !disp_entry.empty |-> 32'(disp_entry.final_step) < GROUPS_PER_REG * 8,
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
  `MVU_ASSERT(PiecePending, w_valid_q && w_write_q |-> w_full_q || w_windows_q != '0, clk_i, rst_ni)
  `MVU_ASSERT(ScalarHeldOnce, disp_fire && disp_entry.kind == KIND_FROM_SCALAR |-> !scalar_held_q,
              clk_i, rst_ni)
  `MVU_ASSERT(BeatQueueBehindHead, beat_queued_valid |-> beat_valid_q, clk_i, rst_ni)
  `MVU_ASSERT(BeatSlotKnown, opnd_valid_i |-> beat_valid_q && beat_q.slot == opnd_i.slot, clk_i,
              rst_ni)
  `MVU_ASSERT(StepsOutFit, step_issue |-> steps_out_q != '1, clk_i, rst_ni)
  `MVU_ASSERT(StepsOutDrain, w_drain |-> steps_out_q != '0, clk_i, rst_ni)
  `MVU_ASSERT(IdleQuiet, idle_o |-> !rq_valid_o && !op_valid && !w_valid_q && !cpl_valid_o, clk_i,
              rst_ni)

endmodule
