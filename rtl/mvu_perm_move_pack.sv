// First stage of the funnel path. vcompress keeps the elements of a source
// group that its vs1 mask selects and closes them up towards byte 0. A kept
// byte moves down by the number of dropped bytes below it, one bit of that
// distance per level from the lowest, so two kept bytes never meet. Slides
// pass through the same network with every byte kept except those past VLMAX
// of a fractional group, and the last level sits after the register to keep
// the operand-to-register path in one cycle.
`include "mvu_assert.svh"

module mvu_perm_move_pack
  import mvu_pkg::*;
  import mvu_perm_move_pkg::*;
(
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  input logic        take_i,
  input opnd_t       opnd_i,
  input move_entry_t entry_i,
  input move_entry_t ring_i   [MOVE_ENTRIES],
  input logic        advance_i,

  output logic                   valid_o,
  output logic [    GROUP_W-1:0] data_o,
  output logic [  MOVE_BYTE_W:0] count_o,
  output logic [MASK_STEP_W-1:0] active_o,
  output logic [MOVE_STEP_W-1:0] step_o,
  output logic                   entry_ptr_o,
  output logic                   slide_o,
  output logic                   pre_o,
  output logic                   fresh_o,
  output logic                   final_o
);

  localparam int unsigned LastLevel = MOVE_BYTE_W - 1;
  localparam int unsigned LastShift = 1 << LastLevel;

  logic                   valid_q;
  logic [    GROUP_W-1:0] data_q;
  logic [GROUP_BYTES-1:0] last_move_q;
  logic [  MOVE_BYTE_W:0] count_q;
  logic [MASK_STEP_W-1:0] active_q;
  logic [MOVE_STEP_W-1:0] step_q;
  logic                   entry_ptr_q;
  logic                   slide_q;
  logic                   pre_q;
  logic                   fresh_q;
  logic                   final_q;

  logic                   slide;
  logic [    GROUP_W-1:0] data;
  logic [  MOVE_BYTE_W:0] count;
  logic [MASK_STEP_W-1:0] active;
  logic [GROUP_BYTES-1:0] last_move;

  // Body bounds per ring entry. They depend on entry registers only, so a
  // step needs just a compare against the group holding each bound.
  logic [       VL_W-1:0] upper_group [MOVE_ENTRIES];
  logic [       VL_W-1:0] lower_group [MOVE_ENTRIES];
  logic [MASK_STEP_W-1:0] group_elems [MOVE_ENTRIES];
  logic [MASK_STEP_W-1:0] upper_part  [MOVE_ENTRIES];
  logic [MASK_STEP_W-1:0] lower_part  [MOVE_ENTRIES];

  always_comb begin
    for (int entry = 0; entry < MOVE_ENTRIES; entry++) begin
      logic [2:0] shift;
      logic [MOVE_BYTE_W-1:0] upper_rest;
      logic [MOVE_BYTE_W-1:0] lower_rest;
      shift = elem_log(ring_i[entry].sew);
      upper_group[entry] = ring_i[entry].vl >> shift;
      lower_group[entry] = ring_i[entry].lower >> shift;
      upper_rest = MOVE_BYTE_W'(ring_i[entry].vl) & MOVE_BYTE_W'((1 << shift) - 1);
      lower_rest = MOVE_BYTE_W'(ring_i[entry].lower) & MOVE_BYTE_W'((1 << shift) - 1);
      for (int k = 0; k < MASK_STEP_W; k++) begin
        group_elems[entry][k] = (k < (MASK_STEP_W >> ring_i[entry].sew));
        upper_part[entry][k]  = (MOVE_BYTE_W'(k) < upper_rest) && group_elems[entry][k];
        lower_part[entry][k]  = (MOVE_BYTE_W'(k) >= lower_rest) && group_elems[entry][k];
      end
    end
  end

  assign slide = (move_kind_e'(opnd_i.ctx[CTX_KIND+:2]) != MOVE_COMPRESS);

  always_comb begin
    logic [MOVE_STEP_W-1:0] step;
    logic [MASK_STEP_W-1:0] window[4];
    logic ptr;
    logic [VL_W-1:0] step_wide;
    logic [MASK_STEP_W-1:0] upto;
    logic [MASK_STEP_W-1:0] from;
    logic [MASK_STEP_W-1:0] body;
    logic [MASK_STEP_W-1:0] chosen;
    logic [GROUP_BYTES-1:0] keep;
    logic [MOVE_BYTE_W:0] sum[GROUP_BYTES];
    logic [MOVE_BYTE_W:0] drop_below[GROUP_BYTES];
    logic [7:0] bytes[GROUP_BYTES];
    logic [GROUP_BYTES-1:0] live;

    step = opnd_i.ctx[CTX_STEP+:MOVE_STEP_W];

    // Body elements of the step
    ptr = opnd_i.ctx[CTX_ENTRY];
    step_wide = VL_W'(step);
    if (step_wide < upper_group[ptr]) upto = group_elems[ptr];
    else if (step_wide == upper_group[ptr]) upto = upper_part[ptr];
    else upto = '0;
    if (step_wide < lower_group[ptr]) from = '0;
    else if (step_wide == lower_group[ptr]) from = lower_part[ptr];
    else from = '1;
    body   = upto & from;
    active = entry_i.vm ? body : body & opnd_i.mask;

    // Mask windows, one per SEW so the step selects through a multiplexer
    // rather than a shifter. The e8 window wraps after eight steps because a
    // mask group covers eight e8 groups.
    window[0] = opnd_i.a[MASK_STEP_W*step[2:0]+:MASK_STEP_W];
    window[1] = MASK_STEP_W'(opnd_i.a[(MASK_STEP_W/2)*step+:MASK_STEP_W/2]);
    window[2] = MASK_STEP_W'(opnd_i.a[(MASK_STEP_W/4)*step+:MASK_STEP_W/4]);
    window[3] = MASK_STEP_W'(opnd_i.a[(MASK_STEP_W/8)*step+:MASK_STEP_W/8]);
    chosen = window[entry_i.sew] & body;
    if (slide) begin
      for (int index = 0; index < GROUP_BYTES; index++) begin
        keep[index] = opnd_i.ctx[CTX_SOURCE] && ((MOVE_BYTE_W + 1)'(index) < entry_i.src_bytes);
      end
    end else begin
      keep = byte_enables(chosen, entry_i.sew);
    end

    // Sklansky prefix count of dropped bytes
    for (int index = 0; index < GROUP_BYTES; index++) begin
      sum[index] = (MOVE_BYTE_W + 1)'(!keep[index]);
    end
    for (int level = 0; level < MOVE_BYTE_W; level++) begin
      for (int index = 0; index < GROUP_BYTES; index++) begin
        if (index[level]) begin
          sum[index] = sum[index] + sum[((index>>level)<<level)-1];
        end
      end
    end
    for (int index = 0; index < GROUP_BYTES; index++) begin
      drop_below[index] = sum[index] - (MOVE_BYTE_W + 1)'(!keep[index]);
      bytes[index] = opnd_i.b[8*index+:8];
      live[index] = keep[index];
    end
    count = (MOVE_BYTE_W + 1)'(GROUP_BYTES) - sum[GROUP_BYTES-1];

    // Each level ORs the byte that stays with the byte that moves in, which is
    // safe because two kept bytes never meet. A byte that leaves or was
    // dropped reads as zero.
    for (int level = 0; level < LastLevel; level++) begin
      for (int index = 0; index < GROUP_BYTES; index++) begin
        logic stay;
        logic arrive;
        stay = live[index] && !drop_below[index][level];
        arrive = (index + (1 << level) < GROUP_BYTES) && live[index+(1<<level)] &&
            drop_below[index+(1<<level)][level];
        bytes[index] = ({8{stay}} & bytes[index]) |
            ({8{arrive}} & ((index + (1 << level) < GROUP_BYTES) ? bytes[index+(1<<level)] : 8'd0));
        drop_below[index] = ({(MOVE_BYTE_W + 1){stay}} & drop_below[index]) |
            ({(MOVE_BYTE_W + 1){arrive}} & ((index + (1 << level) < GROUP_BYTES) ?
                                            drop_below[index+(1<<level)] : '0));
        live[index] = stay || arrive;
      end
    end

    for (int index = 0; index < GROUP_BYTES; index++) begin
      data[8*index+:8] = bytes[index];
      last_move[index] = live[index] && drop_below[index][LastLevel];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (!valid_q || advance_i) begin
      valid_q <= take_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      data_q <= data;
      last_move_q <= last_move;
      count_q <= count;
      active_q <= active;
      step_q <= opnd_i.ctx[CTX_STEP+:MOVE_STEP_W];
      entry_ptr_q <= opnd_i.ctx[CTX_ENTRY];
      slide_q <= slide;
      pre_q <= opnd_i.ctx[CTX_PRE];
      fresh_q <= opnd_i.ctx[CTX_FRESH];
      final_q <= opnd_i.ctx[CTX_FINAL];
    end
  end

  // Last level, after the register
  always_comb begin
    for (int index = 0; index < GROUP_BYTES; index++) begin
      data_o[8*index+:8] = last_move_q[index] ? 8'd0 : data_q[8*index+:8];
    end
    for (int index = 0; index < GROUP_BYTES - LastShift; index++) begin
      if (last_move_q[index+LastShift]) data_o[8*index+:8] |= data_q[8*(index+LastShift)+:8];
    end
  end

  assign valid_o = valid_q;
  assign count_o = count_q;
  assign active_o = active_q;
  assign step_o = step_q;
  assign entry_ptr_o = entry_ptr_q;
  assign slide_o = slide_q;
  assign pre_o = pre_q;
  assign fresh_o = fresh_q;
  assign final_o = final_q;

  // Unused entry and operand fields
  logic unused_fields;
  assign unused_fields = ^{entry_i, opnd_i};

  `MVU_ASSERT(TakeWhenFree, take_i |-> !valid_q || advance_i, clk_i, rst_ni)
  `MVU_ASSERT(AdvanceWhenValid, advance_i |-> valid_q, clk_i, rst_ni)
  `MVU_ASSERT(CountFits, valid_q |-> count_q <= (MOVE_BYTE_W + 1)'(GROUP_BYTES), clk_i, rst_ni)

endmodule
