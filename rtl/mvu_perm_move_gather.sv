// vrgather and vrgatherei16. The source register group is first copied into
// a buffer with one copy per lane, so every lane can read an element of its
// own each cycle. The index group then stays on the operand channel while
// each lane walks its own elements, and it is taken with the last buffer
// read. Each lane rotates the element it reads straight into its byte
// position in the result word.
`include "mvu_assert.svh"

module mvu_perm_move_gather
  import mvu_pkg::*;
  import mvu_perm_move_pkg::*;
(
  input logic clk_i,
  // verilator lint_off SYNCASYNCNET
  input logic rst_ni,
  // verilator lint_on SYNCASYNCNET

  input  logic        fill_take_i,
  input  logic        index_valid_i,
  output logic        index_done_o,
  input  opnd_t       opnd_i,
  input  move_entry_t opnd_entry_i,
  input  move_entry_t ring_i       [MOVE_ENTRIES],

  output logic read_valid_o,

  input  logic    w_free_i,
  output logic    load_o,
  output logic    final_o,
  output wr_req_t wr_o
);

  localparam int unsigned WordW = $clog2(NUM_LANES);
  localparam int unsigned LaneByteW = $clog2(LANE_BYTES);
  localparam int unsigned CycleW = $clog2(LANE_BYTES);

  // Source buffer, one copy per lane

  logic [ NUM_LANES-1:0] lane_read;
  logic [MOVE_ROW_W-1:0] lane_row  [NUM_LANES];
  logic [   GROUP_W-1:0] lane_data [NUM_LANES];

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_buffer
    mvu_ram_1r1w #(
        .DEPTH(MOVE_ROWS),
        .WIDTH(GROUP_W)
    ) u_buffer (
      .clk_i    (clk_i),
      .rd_en_i  (lane_read[lane]),
      .rd_addr_i(lane_row[lane]),
      .rd_data_o(lane_data[lane]),
      .wr_en_i  (fill_take_i),
      .wr_addr_i(opnd_i.ctx[CTX_STEP+:MOVE_ROW_W]),
      .wr_data_i(opnd_i.b),
      .wr_mask_i('1)
    );
  end

  // Index walk

  logic [CycleW-1:0] index_cycle_q;
  logic [CycleW-1:0] index_cycles;
  logic              index_advance;
  logic              read_free;

  assign index_cycles  = CycleW'((LANE_BYTES >> opnd_entry_i.sew) - 1);
  assign index_advance = index_valid_i && read_free;
  assign index_done_o  = index_advance && (index_cycle_q == index_cycles);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_cycle_q <= '0;
    end else if (index_done_o) begin
      index_cycle_q <= '0;
    end else if (index_advance) begin
      index_cycle_q <= index_cycle_q + 1'b1;
    end
  end

  // Lane indices. Indices at or past VLMAX read as zero, and only the low ten
  // bits need a compare because VLMAX is at most 512.
  logic [  NUM_LANES-1:0] read_in_range;
  logic [MOVE_BYTE_W-1:0] read_offset   [NUM_LANES];

  always_comb begin
    logic [1:0] step;
    logic [CycleW-1:0] cycle;
    step  = opnd_i.ctx[CTX_STEP+:2];
    cycle = index_cycle_q;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [LANE_W-1:0] index;
      logic [VL_W+3:0] byte_address;
      logic high;
      if (opnd_entry_i.index16) begin
        unique case (opnd_entry_i.sew)
          SEW_8: begin
            if (lane < NUM_LANES / 2) index = LANE_W'(opnd_i.a[128*lane+16*cycle+:16]);
            else index = LANE_W'(opnd_i.b[128*(lane-NUM_LANES/2)+16*cycle+:16]);
          end
          SEW_16:  index = LANE_W'(opnd_i.a[64*lane+16*cycle[1:0]+:16]);
          SEW_32:  index = LANE_W'(opnd_i.a[128*step[0]+32*lane+16*cycle[0]+:16]);
          default: index = LANE_W'(opnd_i.a[64*step[1:0]+16*lane+:16]);
        endcase
      end else begin
        unique case (opnd_entry_i.sew)
          SEW_8:   index = LANE_W'(opnd_i.a[64*lane+8*cycle+:8]);
          SEW_16:  index = LANE_W'(opnd_i.a[64*lane+16*cycle[1:0]+:16]);
          SEW_32:  index = LANE_W'(opnd_i.a[64*lane+32*cycle[0]+:32]);
          default: index = opnd_i.a[64*lane+:64];
        endcase
      end
      high = (index[LANE_W-1:VL_W] != '0);
      if (opnd_entry_i.index_scalar) begin
        index = opnd_entry_i.scalar;
        high  = opnd_entry_i.index_high;
      end
      read_in_range[lane] = !high && (index[VL_W-1:0] < opnd_entry_i.vlmax);
      byte_address = (VL_W + 4)'(index[VL_W-1:0]) << opnd_entry_i.sew;
      lane_row[lane] = MOVE_ROW_W'(byte_address >> MOVE_BYTE_W);
      read_offset[lane] = byte_address[MOVE_BYTE_W-1:0];
      lane_read[lane] = index_advance;
    end
  end

  // Element stage

  move_entry_t                   read_entry;
  logic                          read_valid_q;
  logic                          read_entry_ptr_q;
  logic        [MOVE_STEP_W-1:0] read_dst_q;
  logic                          read_final_q;
  logic                          read_end_q;
  logic        [     CycleW-1:0] read_cycle_q;
  logic        [MASK_STEP_W-1:0] read_active_q;
  logic        [  NUM_LANES-1:0] read_in_range_q;
  logic        [MOVE_BYTE_W-1:0] read_offset_q    [NUM_LANES];
  logic        [     LANE_W-1:0] result_q         [NUM_LANES];
  logic        [     LANE_W-1:0] result           [NUM_LANES];
  logic        [MASK_STEP_W-1:0] index_active;
  logic                          read_advance;

  assign read_entry = ring_i[read_entry_ptr_q];
  assign read_advance = read_valid_q && (!read_end_q || w_free_i);
  assign read_free = !read_valid_q || read_advance;
  assign read_valid_o = read_valid_q;

  always_comb begin
    index_active =
        body_elems(opnd_entry_i.sew, opnd_i.ctx[CTX_STEP+:MOVE_STEP_W], opnd_entry_i.vl, '0);
    if (!opnd_entry_i.vm) index_active &= opnd_i.mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else if (read_free) begin
      read_valid_q <= index_advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (index_advance) begin
      read_entry_ptr_q <= opnd_i.ctx[CTX_ENTRY];
      read_dst_q <= opnd_i.ctx[CTX_STEP+:MOVE_STEP_W];
      read_final_q <= opnd_i.ctx[CTX_FINAL];
      read_end_q <= index_done_o;
      read_cycle_q <= index_cycle_q;
      read_active_q <= index_active;
      read_in_range_q <= read_in_range;
      read_offset_q <= read_offset;
    end
  end

  // Pick and rotate
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [LANE_W-1:0] word;
      logic [LaneByteW-1:0] position;
      logic [LaneByteW-1:0] amount;
      logic [LANE_BYTES-1:0] place;
      word = lane_data[lane][LANE_W*read_offset_q[lane][MOVE_BYTE_W-1-:WordW]+:LANE_W];
      position = LaneByteW'(read_cycle_q << read_entry.sew);
      amount = read_offset_q[lane][LaneByteW-1:0] - position;
      for (int level = 0; level < LaneByteW; level++) begin
        if (amount[level]) word = (word >> (8 << level)) | (word << (LANE_W - (8 << level)));
      end
      for (int index = 0; index < LANE_BYTES; index++) begin
        place[index] = ((LaneByteW + 1)'(index) >= (LaneByteW + 1)'(position)) &&
            ((LaneByteW + 1)'(index) < (LaneByteW + 1)'(position) + (LaneByteW + 1)'(1 << read_entry.sew));
        result[lane][8*index+:8] = !place[index] ? result_q[lane][8*index+:8] :
            read_in_range_q[lane] ? word[8*index+:8] : 8'd0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_advance) begin
      result_q <= result;
    end
  end

  always_comb begin
    load_o = read_advance && read_end_q;
    final_o = read_final_q;
    wr_o = '0;
    wr_o.slot = read_entry.slot;
    wr_o.group = {read_entry.vd, 1'b0} + GROUP_IDX_W'(read_dst_q);
    wr_o.kind = WR_FULL;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      wr_o.data[LANE_W*lane+:LANE_W] = result[lane];
    end
    wr_o.be   = byte_enables(read_active_q, read_entry.sew);
    wr_o.last = 1'b1;
  end

  // Unused entry and operand fields
  logic unused_fields;
  assign unused_fields = ^{opnd_entry_i, read_entry, opnd_i};

  `MVU_ASSERT(FillWhileIdle, fill_take_i |-> index_cycle_q == '0, clk_i, rst_ni)
  `MVU_ASSERT(IndexHeld, index_valid_i && index_cycle_q != '0 |-> $past(index_valid_i), clk_i,
              rst_ni)
  `MVU_ASSERT(
      RowInBuffer,
      index_advance && opnd_entry_i.index_scalar && !opnd_entry_i.index_high |-> lane_row[0] == opnd_entry_i.fill_base,
      clk_i, rst_ni)

endmodule
