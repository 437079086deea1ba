// Element stepper of the pre-pass walker for strided, indexed and segment
// accesses. We hand the walker one field element per cycle with its address,
// and pass the inactive elements of a held mask word or index group in one
// step, so a word with no active element costs a single cycle. A strided
// address follows the elements passed through a serial shift-add multiply of
// the distance, one bit per cycle, and an indexed one is summed from the held
// index group.
`include "mvu_assert.svh"

module mvu_lsu_addr_elem
  import mvu_pkg::*;
#(
    localparam int unsigned ChunkW = CTX_W - LSU_TAG_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Instruction under the step stage
    input logic                  live_i,
    input logic                  restart_i,
    input logic  [LSU_TAG_W-1:0] tag_i,
    input logic                  masked_i,
    input logic                  indexed_i,
    input vsew_e                 eew_i,
    input vsew_e                 index_eew_i,
    input logic  [          2:0] nf_i,
    input logic  [     XLEN-1:0] base_i,
    input logic  [     XLEN-1:0] stride_i,
    input logic  [     VL_W-1:0] vstart_i,
    input logic  [     VL_W-1:0] vl_i,

    // Operand queue head
    input  logic                   chunk_valid_i,
    input  logic [  LSU_TAG_W-1:0] chunk_tag_i,
    input  logic [     ChunkW-1:0] chunk_num_i,
    input  logic [MASK_STEP_W-1:0] chunk_mask_i,
    input  logic [    GROUP_W-1:0] chunk_index_i,
    output logic                   chunk_pop_o,

    // Current field element
    output logic            valid_o,
    input  logic            take_i,
    output logic [VL_W-1:0] pos_o,
    output logic [XLEN-1:0] vaddr_o,
    output logic            active_o,
    output logic            last_o
);

  localparam int unsigned ElemOffsetW = $clog2(MASK_STEP_W);

  // Field element position
  function automatic logic [1:0] field_bits(input logic [2:0] nf);
    if (nf == 3'd0) return 2'd0;
    if (nf == 3'd1) return 2'd1;
    if (nf <= 3'd3) return 2'd2;
    return 2'd3;
  endfunction

  function automatic logic [XLEN-1:0] index_value(
      input logic [GROUP_W-1:0] group, input logic [ElemOffsetW-1:0] elem, input vsew_e eew);
    logic [XLEN-1:0] shifted;
    logic [4:0] byte_offset;
    byte_offset = 5'(elem << eew);
    shifted = XLEN'(group >> {byte_offset, 3'b0});
    unique case (eew)
      SEW_8:   return XLEN'(shifted[7:0]);
      SEW_16:  return XLEN'(shifted[15:0]);
      SEW_32:  return XLEN'(shifted[31:0]);
      default: return shifted[63:0];
    endcase
  endfunction

  // Lowest set bit
  function automatic logic [ElemOffsetW-1:0] lowest_bit(input logic [MASK_STEP_W-1:0] bits);
    logic [ElemOffsetW-1:0] result;
    result = '0;
    for (int index = MASK_STEP_W - 1; index >= 0; index--) begin
      if (bits[index]) result = ElemOffsetW'(index);
    end
    return result;
  endfunction

  logic started_q;
  logic [VL_W-1:0] mult_left_q;
  logic [VL_W-1:0] lag_q;
  logic [XLEN-1:0] stride_shifted_q;
  logic [VL_W-1:0] elem_q;
  logic [2:0] field_q;
  logic [XLEN-1:0] seg_base_q;
  logic chunk_held_q;
  logic [ChunkW-1:0] chunk_num_q;
  logic [MASK_STEP_W-1:0] chunk_mask_q;
  logic [GROUP_W-1:0] chunk_index_q;

  // Chunk intake. A head of another tag is dropped only while we wait for a
  // chunk, because once we hold our last chunk it may belong to the next
  // instruction.
  logic need_chunk;
  logic [2:0] chunk_shift;
  logic [ChunkW-1:0] cur_chunk, next_chunk;
  logic chunk_hit, head_tag_ok, head_is_cur, head_is_next, head_stale;
  logic [ElemOffsetW-1:0] cur_offset;

  assign need_chunk = masked_i || indexed_i;
  assign chunk_shift = indexed_i ? 3'(5 - int'(index_eew_i)) : 3'd5;
  assign cur_chunk = ChunkW'(elem_q >> chunk_shift);
  assign next_chunk = cur_chunk + 1'b1;
  assign cur_offset = ElemOffsetW'(elem_q) & ElemOffsetW'((6'd1 << chunk_shift) - 1'b1);
  assign chunk_hit = chunk_held_q && chunk_num_q == cur_chunk;
  assign head_tag_ok = chunk_valid_i && chunk_tag_i == tag_i;
  assign head_is_cur = head_tag_ok && chunk_num_i == cur_chunk;
  assign head_is_next = head_tag_ok && chunk_num_i == next_chunk;
  assign head_stale = live_i && started_q && need_chunk && !chunk_hit && chunk_valid_i &&
      !head_tag_ok;

  // Next active element of the held chunk
  logic [MASK_STEP_W-1:0] rest, ahead;
  logic [ElemOffsetW:0] to_chunk_end, window, distance;
  logic [VL_W-1:0] to_vl;
  logic found, closing;

  assign rest = chunk_mask_q >> cur_offset;
  assign to_chunk_end = (ElemOffsetW + 1)'((6'd1 << chunk_shift) - cur_offset);
  assign to_vl = vl_i - elem_q;
  assign window = to_vl < VL_W'(to_chunk_end) ? (ElemOffsetW + 1)'(to_vl) : to_chunk_end;

  always_comb begin
    for (int index = 0; index < MASK_STEP_W; index++) begin
      ahead[index] = rest[index] && index != 0 && (ElemOffsetW + 1)'(index) < window;
    end
  end

  assign found = ahead != '0;
  assign distance = found ? (ElemOffsetW + 1)'(lowest_bit(ahead)) : to_chunk_end;
  assign closing = !found && to_vl <= VL_W'(to_chunk_end);

  // Current field element. An inactive element is passed without the walker,
  // except when no active element is left, where it goes out as the closing
  // empty step without waiting for its address.
  logic at_elem, active, addr_ready, ready, skip, elem_last, advance, fill;

  assign at_elem = live_i && started_q && (!need_chunk || chunk_hit);
  assign active = !masked_i || rest[0];
  assign addr_ready = indexed_i || (mult_left_q == '0 && lag_q == '0);
  assign ready = at_elem && (active ? addr_ready : closing);
  assign skip = at_elem && !active && !closing;
  assign elem_last = active ? elem_q == vl_i - 1'b1 && field_q == nf_i : closing;
  assign advance = ready && take_i && (field_q == nf_i || !active);
  assign fill = live_i && started_q && need_chunk && !chunk_hit && head_is_cur;

  // Elements passed
  logic [VL_W-1:0] next_elem;
  logic new_chunk, load_next;

  assign next_elem = elem_q + (skip ? VL_W'(distance) : VL_W'(1));
  assign new_chunk = skip ? !found : to_chunk_end == (ElemOffsetW + 1)'(1);
  assign load_next = (advance || skip) && need_chunk && new_chunk && head_is_next;

  // Strided distance multiply. The distance still owed to the segment address
  // waits in lag_q while the multiply is busy. A run of inactive words only
  // adds to it, so it is multiplied once, when the skipping stops.
  logic mult_idle, fuse, launch;
  logic [VL_W-1:0] count;
  logic [XLEN-1:0] addend;

  assign mult_idle = mult_left_q == '0;
  assign fuse = skip && mult_idle && lag_q == '0;
  assign launch = mult_idle && lag_q != '0 && !skip;
  assign count = fuse ? VL_W'(distance) : launch ? lag_q : VL_W'(1);
  assign addend = !mult_idle ? (mult_left_q[0] ? stride_shifted_q : '0) :
      (count[0] ? stride_i : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      mult_left_q <= '0;
      lag_q <= '0;
      elem_q <= '0;
      field_q <= '0;
      chunk_held_q <= 1'b0;
    end else if (restart_i || !live_i) begin
      started_q <= 1'b0;
      chunk_held_q <= 1'b0;
    end else if (!started_q) begin
      started_q <= 1'b1;
      mult_left_q <= indexed_i ? '0 : vstart_i;
      lag_q <= '0;
      elem_q <= vstart_i;
      field_q <= '0;
    end else begin
      mult_left_q <= mult_idle ? count >> 1 : mult_left_q >> 1;
      if (skip && !fuse) begin
        lag_q <= lag_q + VL_W'(distance);
      end else if (launch) begin
        lag_q <= '0;
      end
      if (fill) begin
        chunk_held_q <= 1'b1;
      end
      if (ready && take_i) begin
        field_q <= advance ? '0 : field_q + 1'b1;
      end
      if (advance || skip) begin
        elem_q <= next_elem;
        if (need_chunk && new_chunk) begin
          chunk_held_q <= head_is_next;
        end
      end
    end
  end

  // Segment address and chunk payload
  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      seg_base_q <= base_i;
      stride_shifted_q <= stride_i;
    end else if (!mult_idle || fuse || launch || advance) begin
      seg_base_q <= seg_base_q + addend;
      stride_shifted_q <= (mult_idle ? stride_i : stride_shifted_q) << 1;
    end
    if (fill || load_next) begin
      chunk_num_q   <= chunk_num_i;
      chunk_mask_q  <= chunk_mask_i;
      chunk_index_q <= chunk_index_i;
    end
  end

  // Element address
  logic [XLEN-1:0] elem_base;
  logic [1:0] fbits;

  assign elem_base = indexed_i ? base_i + index_value(chunk_index_q, cur_offset, index_eew_i) :
      seg_base_q;
  assign fbits = field_bits(nf_i);

  // The closing step carries element vl - 1, where an empty entry of an
  // element access always ends, whatever element the skipping stopped at.
  assign chunk_pop_o = head_stale || fill || load_next;
  assign valid_o = ready;
  assign pos_o = active ? (elem_q << fbits) | VL_W'(field_q) : (vl_i - 1'b1) << fbits;
  assign vaddr_o = elem_base + (XLEN'(field_q) << eew_i);
  assign active_o = active;
  assign last_o = elem_last;

  `MVU_ASSERT(FillOnlyWhenMissing, fill |-> !ready, clk_i, rst_ni)
  `MVU_ASSERT(FieldInsideSegment, ready |-> field_q <= nf_i, clk_i, rst_ni)
  `MVU_ASSERT(ElemInsideVl, ready |-> elem_q < vl_i, clk_i, rst_ni)
  `MVU_ASSERT(SkipInsideVl, skip |-> next_elem < vl_i, clk_i, rst_ni)
  `MVU_ASSERT(SkipToActive, skip && found |=> !at_elem || active, clk_i, rst_ni)

endmodule
