// Second stage of the funnel path, shared by the slides and vcompress. Each
// group from the pack stage is rotated by a byte amount and merged with the
// held bytes below a threshold. A slide rotates every source group by its
// offset and holds it for the next destination group, while vcompress rotates
// each packed group up to its accumulator's fill level, writes the
// accumulator when it fills and holds the overflow.
`include "mvu_assert.svh"

module mvu_perm_move_funnel
  import mvu_pkg::*;
  import mvu_perm_move_pkg::*;
(
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  // Pack stage
  input  logic                          valid_i,
  input  logic        [    GROUP_W-1:0] data_i,
  input  logic        [  MOVE_BYTE_W:0] count_i,
  input  logic        [MASK_STEP_W-1:0] active_i,
  input  logic        [MOVE_STEP_W-1:0] step_i,
  input  logic                          entry_ptr_i,
  input  move_entry_t                   ring_i     [MOVE_ENTRIES],
  input  logic                          slide_i,
  input  logic                          pre_i,
  input  logic                          fresh_i,
  input  logic                          final_i,
  output logic                          advance_o,

  // Write stage
  input  logic    w_free_i,
  output logic    load_o,
  output logic    write_o,
  output logic    final_o,
  output wr_req_t wr_o,
  output logic    flush_o
);

  logic        [    GROUP_W-1:0] held_q;
  logic        [MOVE_BYTE_W-1:0] fill_q;
  logic        [MOVE_STEP_W-1:0] fill_dst_q;
  logic                          fill_ptr_q;
  logic                          flush_q;
  logic                          entry_ptr;
  move_entry_t                   entry;

  logic        [MOVE_BYTE_W-1:0] fill;
  logic        [MOVE_BYTE_W-1:0] fill_next;
  logic                          pack_full;
  logic        [MOVE_STEP_W-1:0] pack_dst;
  logic        [    GROUP_W-1:0] rotated;
  logic        [GROUP_BYTES-1:0] below;
  logic                          flush_write;

  // The pack stage may already hold the next instruction while a flush
  // waits, so the flush keeps its own entry
  assign entry_ptr = flush_q ? fill_ptr_q : entry_ptr_i;
  assign entry = ring_i[entry_ptr];

  // Shared rotator and merge. A fresh slide merges nothing because the bytes
  // it would take from the held group are never enabled.
  always_comb begin
    logic [MOVE_BYTE_W-1:0] amount;
    logic [  MOVE_BYTE_W:0] threshold;
    logic [MOVE_BYTE_W+1:0] total;

    fill = fresh_i ? '0 : fill_q;
    total = (MOVE_BYTE_W + 2)'(fill) + (MOVE_BYTE_W + 2)'(count_i);
    pack_full = (total >= (MOVE_BYTE_W + 2)'(GROUP_BYTES));
    fill_next = total[MOVE_BYTE_W-1:0];
    pack_dst = fresh_i ? '0 : fill_dst_q;

    if (flush_q) begin
      amount = '0;
      threshold = (MOVE_BYTE_W + 1)'(fill_q);
    end else if (slide_i) begin
      amount = entry.rotate;
      threshold = fresh_i ? '0 : entry.held_bytes;
    end else begin
      amount = MOVE_BYTE_W'(-fill);
      threshold = (MOVE_BYTE_W + 1)'(fill);
    end

    rotated = data_i;
    for (int level = 0; level < MOVE_BYTE_W; level++) begin
      if (amount[level]) begin
        rotated = (rotated >> (8 << level)) | (rotated << (GROUP_W - (8 << level)));
      end
    end

    for (int index = 0; index < GROUP_BYTES; index++) begin
      below[index] = ((MOVE_BYTE_W + 1)'(index) < threshold);
    end
  end

  assign flush_write = flush_q && w_free_i;
  assign advance_o   = valid_i && !flush_q && w_free_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else if (flush_write) begin
      flush_q <= 1'b0;
    end else if (advance_o && !slide_i && final_i && fill_next != '0) begin
      flush_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    // Held bytes below the threshold stay unless the group moves on whole
    for (int index = 0; index < GROUP_BYTES; index++) begin
      if (advance_o && (slide_i || pack_full || !below[index])) begin
        held_q[8*index+:8] <= rotated[8*index+:8];
      end
    end
    if (advance_o && !slide_i) begin
      fill_q <= fill_next;
      fill_dst_q <= pack_dst + MOVE_STEP_W'(pack_full);
      fill_ptr_q <= entry_ptr_i;
    end
  end

  // Write request
  always_comb begin
    logic [VL_W:0] base;
    logic [VL_W:0] insert_offset;
    logic [MASK_STEP_W-1:0] insert_elem;
    logic [GROUP_BYTES-1:0] insert_bytes;
    logic [LANE_W-1:0] insert_word;

    // Scalar of vslide1up and vslide1down
    base = (VL_W + 1)'(step_i) << elem_log(entry.sew);
    insert_offset = (VL_W + 1)'(entry.insert_at) - base;
    insert_elem = '0;
    if (slide_i && !flush_q && entry.insert && (VL_W + 1)'(entry.insert_at) >= base &&
        insert_offset < (VL_W + 1)'(MASK_STEP_W >> entry.sew)) begin
      insert_elem[insert_offset[MOVE_BYTE_W-1:0]] = 1'b1;
    end
    insert_bytes = byte_enables(insert_elem, entry.sew);
    unique case (entry.sew)
      SEW_8:   insert_word = {8{entry.scalar[7:0]}};
      SEW_16:  insert_word = {4{entry.scalar[15:0]}};
      SEW_32:  insert_word = {2{entry.scalar[31:0]}};
      default: insert_word = entry.scalar;
    endcase

    wr_o = '0;
    wr_o.slot = entry.slot;
    wr_o.kind = WR_FULL;
    wr_o.last = 1'b1;
    // One-hot pick per byte, which maps to a single and-or cell
    for (int index = 0; index < GROUP_BYTES; index++) begin
      logic from_held;
      logic from_rotated;
      from_held = !insert_bytes[index] && below[index];
      from_rotated = !insert_bytes[index] && !below[index];
      wr_o.data[8*index+:8] = ({8{insert_bytes[index]}} & insert_word[8*(index%LANE_BYTES)+:8]) |
          ({8{from_held}} & held_q[8*index+:8]) | ({8{from_rotated}} & rotated[8*index+:8]);
    end

    if (flush_q) begin
      load_o = flush_write;
      write_o = 1'b1;
      final_o = 1'b1;
      wr_o.group = {entry.vd, 1'b0} + GROUP_IDX_W'(fill_dst_q);
      for (int index = 0; index < GROUP_BYTES; index++) begin
        wr_o.be[index] = (MOVE_BYTE_W'(index) < fill_q);
      end
    end else if (slide_i) begin
      load_o = advance_o && !pre_i;
      write_o = 1'b1;
      final_o = final_i;
      wr_o.group = {entry.vd, 1'b0} + GROUP_IDX_W'(step_i);
      wr_o.be = byte_enables(active_i, entry.sew);
    end else begin
      load_o = advance_o && (pack_full || final_i);
      write_o = pack_full;
      final_o = final_i && (fill_next == '0);
      wr_o.group = {entry.vd, 1'b0} + GROUP_IDX_W'(pack_dst);
      wr_o.be = '1;
    end
  end

  assign flush_o = flush_q;

  // Unused entry fields
  logic unused_fields;
  assign unused_fields = ^{entry};

endmodule
