// Move engine types and helpers
package mvu_perm_move_pkg;
  import mvu_pkg::*;

  // Sizes
  localparam int unsigned MOVE_ENTRIES = 2;
  localparam int unsigned MOVE_STEP_W = 4;
  localparam int unsigned MOVE_COUNT_W = MOVE_STEP_W + 1;
  localparam int unsigned MOVE_BYTE_W = $clog2(GROUP_BYTES);
  localparam int unsigned MOVE_ROWS = 16;
  localparam int unsigned MOVE_ROW_W = $clog2(MOVE_ROWS);

  // Step tag bits in ctx
  localparam int unsigned CTX_ENTRY = 0;
  localparam int unsigned CTX_PRE = 1;
  localparam int unsigned CTX_FINAL = 2;
  localparam int unsigned CTX_FRESH = 3;
  localparam int unsigned CTX_SOURCE = 4;
  localparam int unsigned CTX_EXTRA = 5;
  localparam int unsigned CTX_KIND = 6;
  localparam int unsigned CTX_STEP = 8;
  localparam int unsigned CTX_USED = CTX_STEP + MOVE_STEP_W;

  typedef enum logic [1:0] {
    MOVE_UP       = 2'd0,
    MOVE_DOWN     = 2'd1,
    MOVE_GATHER   = 2'd2,
    MOVE_COMPRESS = 2'd3
  } move_kind_e;

  typedef struct packed {
    move_kind_e              kind;
    logic                    insert;
    logic                    index_scalar;
    logic                    index16;
    logic                    empty;
    vsew_e                   sew;
    logic                    vm;
    logic [VL_W-1:0]         vl;
    logic [VL_W-1:0]         vlmax;
    logic [VL_W-1:0]         lower;
    logic [VL_W-1:0]         insert_at;
    logic [MOVE_BYTE_W-1:0]  rotate;
    logic [MOVE_BYTE_W:0]    held_bytes;
    logic [MOVE_BYTE_W:0]    src_bytes;
    logic [MOVE_COUNT_W-1:0] src_skip;
    logic [MOVE_COUNT_W-1:0] src_groups;
    logic [MOVE_COUNT_W-1:0] pre_steps;
    logic [MOVE_STEP_W-1:0]  first_dst;
    logic [MOVE_STEP_W-1:0]  last_dst;
    logic [MOVE_STEP_W-1:0]  fill_base;
    logic                    index_high;
    logic [VREG_W-1:0]       vd;
    logic [VREG_W-1:0]       vs1;
    logic [VREG_W-1:0]       vs2;
    logic [XLEN-1:0]         scalar;
    logic [SLOT_W-1:0]       slot;
  } move_entry_t;

  function automatic logic [2:0] elem_log(input vsew_e sew);
    return 3'(MOVE_BYTE_W) - 3'(sew);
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

  // Elements of group dst in [lower, vl). We take one difference per bound
  // and compare it with constant element numbers, which is far smaller than
  // a comparator per element.
  function automatic logic [MASK_STEP_W-1:0] body_elems(
      input vsew_e sew, input logic [MOVE_STEP_W-1:0] dst, input logic [VL_W-1:0] vl,
      input logic [VL_W-1:0] lower);
    logic [MASK_STEP_W-1:0] elems;
    logic [VL_W:0] base;
    logic [VL_W:0] above;
    logic [VL_W:0] below;
    logic [MOVE_BYTE_W:0] upto;
    logic [MOVE_BYTE_W:0] from;
    base  = (VL_W + 1)'(dst) << elem_log(sew);
    above = (VL_W + 1)'(vl) - base;
    below = (VL_W + 1)'(lower) - base;

    // Clip both bounds to 0 .. GROUP_BYTES
    if (above[VL_W]) upto = '0;
    else if (above >= (VL_W + 1)'(GROUP_BYTES)) upto = (MOVE_BYTE_W + 1)'(GROUP_BYTES);
    else upto = above[MOVE_BYTE_W:0];
    if (below[VL_W]) from = '0;
    else if (below >= (VL_W + 1)'(GROUP_BYTES)) from = (MOVE_BYTE_W + 1)'(GROUP_BYTES);
    else from = below[MOVE_BYTE_W:0];

    for (int k = 0; k < MASK_STEP_W; k++) begin
      elems[k] = (k < (MASK_STEP_W >> sew)) && ((MOVE_BYTE_W + 1)'(k) < upto) &&
          ((MOVE_BYTE_W + 1)'(k) >= from);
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

endpackage
