// Element stepper of the pre-pass walker for strided, indexed and segment
// accesses. We hold the address of the current segment (base + i x stride, or
// base + index[i]) and hand the walker one field element per cycle with its
// address and mask bit. A resumed strided access first multiplies vstart by the
// stride, one bit per cycle.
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

  logic started_q;
  logic [VL_W-1:0] mult_left_q;
  logic [XLEN-1:0] stride_shifted_q;
  logic [VL_W-1:0] elem_q;
  logic [2:0] field_q;
  logic [XLEN-1:0] seg_base_q;
  logic seg_ready_q;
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
  logic [VL_W-1:0] next_elem;
  logic chunk_hit, head_tag_ok, head_is_cur, head_is_next, head_stale;
  logic next_in_chunk;
  logic [ElemOffsetW-1:0] cur_offset, next_offset;

  assign need_chunk = masked_i || indexed_i;
  assign chunk_shift = indexed_i ? 3'(5 - int'(index_eew_i)) : 3'd5;
  assign next_elem = elem_q + 1'b1;
  assign cur_chunk = ChunkW'(elem_q >> chunk_shift);
  assign next_chunk = ChunkW'(next_elem >> chunk_shift);
  assign next_in_chunk = next_chunk == cur_chunk;
  assign cur_offset = ElemOffsetW'(elem_q) & ElemOffsetW'((6'd1 << chunk_shift) - 1'b1);
  assign next_offset = ElemOffsetW'(next_elem) & ElemOffsetW'((6'd1 << chunk_shift) - 1'b1);
  assign chunk_hit = chunk_held_q && chunk_num_q == cur_chunk;
  assign head_tag_ok = chunk_valid_i && chunk_tag_i == tag_i;
  assign head_is_cur = head_tag_ok && chunk_num_i == cur_chunk;
  assign head_is_next = head_tag_ok && chunk_num_i == next_chunk;
  assign head_stale = live_i && started_q && need_chunk && !chunk_hit && chunk_valid_i &&
      !head_tag_ok;

  // Current field element
  logic ready, active, elem_last, advance, fill;

  assign ready = live_i && started_q && mult_left_q == '0 && (!need_chunk || chunk_hit) &&
      (!indexed_i || seg_ready_q);
  assign active = !masked_i || chunk_mask_q[cur_offset];
  assign elem_last = elem_q == vl_i - 1'b1 && (field_q == nf_i || !active);
  assign advance = ready && take_i && (field_q == nf_i || !active);
  assign fill = live_i && started_q && need_chunk && !chunk_hit && head_is_cur;

  // Next segment address
  logic [XLEN-1:0] next_index, next_base;
  logic load_next;

  assign next_index = index_value(
      next_in_chunk ? chunk_index_q : chunk_index_i, next_offset, index_eew_i
  );
  assign load_next = advance && need_chunk && !next_in_chunk && head_is_next;

  always_comb begin
    if (fill && indexed_i) begin
      next_base = base_i + index_value(chunk_index_i, cur_offset, index_eew_i);
    end else if (indexed_i) begin
      next_base = base_i + next_index;
    end else begin
      next_base = seg_base_q + stride_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      mult_left_q <= '0;
      elem_q <= '0;
      field_q <= '0;
      seg_ready_q <= 1'b0;
      chunk_held_q <= 1'b0;
    end else if (restart_i || !live_i) begin
      started_q <= 1'b0;
      chunk_held_q <= 1'b0;
      seg_ready_q <= 1'b0;
    end else if (!started_q) begin
      started_q <= 1'b1;
      mult_left_q <= indexed_i ? '0 : vstart_i;
      elem_q <= vstart_i;
      field_q <= '0;
      seg_ready_q <= !indexed_i;
    end else begin
      if (mult_left_q != '0) begin
        mult_left_q <= mult_left_q >> 1;
      end
      if (fill) begin
        chunk_held_q <= 1'b1;
        seg_ready_q  <= 1'b1;
      end
      if (ready && take_i) begin
        field_q <= advance ? '0 : field_q + 1'b1;
      end
      if (advance) begin
        elem_q <= next_elem;
        if (need_chunk && !next_in_chunk) begin
          chunk_held_q <= head_is_next;
          seg_ready_q  <= !indexed_i || head_is_next;
        end
      end
    end
  end

  // Segment address and chunk payload
  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      seg_base_q <= base_i;
      stride_shifted_q <= stride_i;
    end else if (mult_left_q != '0) begin
      if (mult_left_q[0]) begin
        seg_base_q <= seg_base_q + stride_shifted_q;
      end
      stride_shifted_q <= stride_shifted_q << 1;
    end else if ((fill && indexed_i) ||
                 (advance && (!indexed_i || next_in_chunk || head_is_next))) begin
      seg_base_q <= next_base;
    end
    if (fill || load_next) begin
      chunk_num_q   <= chunk_num_i;
      chunk_mask_q  <= chunk_mask_i;
      chunk_index_q <= chunk_index_i;
    end
  end

  logic [1:0] fbits;

  assign fbits = field_bits(nf_i);
  assign chunk_pop_o = head_stale || fill || load_next;
  assign valid_o = ready;
  assign pos_o = (elem_q << fbits) | VL_W'(field_q);
  assign vaddr_o = seg_base_q + (XLEN'(field_q) << eew_i);
  assign active_o = active;
  assign last_o = elem_last;

  `MVU_ASSERT(FillOnlyWhenMissing, fill |-> !ready, clk_i, rst_ni)
  `MVU_ASSERT(FieldInsideSegment, ready |-> field_q <= nf_i, clk_i, rst_ni)
  `MVU_ASSERT(ElemInsideVl, ready |-> elem_q < vl_i, clk_i, rst_ni)

endmodule
