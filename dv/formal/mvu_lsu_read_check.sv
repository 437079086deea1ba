// Read ids and reorder buffer slots of mvu_lsu_load_read against a model of
// the bursts in flight. Every burst reserves its slots in issue order, every
// read beat lands once in the next slot of its own burst with the burst's
// load entry, and no slot is written twice or left unwritten. The proofs need
// the model tied to the id table, so the invariants at the end name registers.
`include "mvu_formal.svh"

module mvu_lsu_read_check
  import mvu_pkg::*;
#(
  parameter int unsigned ROB_DEPTH = 64,
  parameter int unsigned MAX_BEATS = 16,
  parameter int unsigned BEAT_W = 8,
  localparam int unsigned RobIdxW = $clog2(ROB_DEPTH),
  localparam int unsigned RobCountW = RobIdxW + 1,
  localparam int unsigned NumIds = 1 << AXI_ID_W,
  localparam int unsigned IdCountW = $clog2(MAX_BEATS)
) (
  input logic clk_i,
  input logic rst_ni,

  // Ports of mvu_lsu_load_read
  input logic                  rob_write_o,
  input logic [   RobIdxW-1:0] rob_write_index_o,
  input logic [LSU_INSN_W-1:0] rob_write_entry_o,
  input logic                  rob_pop_i,
  input logic                  axi_ar_valid_o,
  input logic                  axi_ar_ready_i,
  input axi_ar_t               axi_ar_o,
  input logic                  axi_r_valid_i,
  input logic                  axi_r_ready_o,
  input axi_r_t                axi_r_i,

  // Burst issue, for the model
  input logic                  ar_issue,
  input logic [  AXI_ID_W-1:0] free_id,
  input logic [    BEAT_W-1:0] ar_len,
  input logic [LSU_INSN_W-1:0] ar_entry,

  // Id table and buffer space, for the invariants only
  input logic [    NumIds-1:0] id_busy_q,
  input logic [   RobIdxW-1:0] id_next_q [NumIds],
  input logic [  IdCountW-1:0] id_count_q[NumIds],
  input logic [    BEAT_W-1:0] id_len_q  [NumIds],
  input logic [LSU_INSN_W-1:0] id_entry_q[NumIds],
  input logic [   RobIdxW-1:0] rob_tail_q,
  input logic [ RobCountW-1:0] rob_used_q,
  input logic                  r_beat,
  input logic [  AXI_ID_W-1:0] beat_id_q,
  input logic                  beat_last_q,
  input logic                  ar_started_q,
  input logic [    BEAT_W-1:0] ar_left_q,
  input logic [   PADDR_W-1:0] ar_next_q
);

  typedef logic [RobIdxW-1:0] rob_idx_t;

  // Distance from base to slot around the buffer
  function automatic logic [RobCountW-1:0] distance(input int unsigned slot, input rob_idx_t base);
    rob_idx_t offset;
    offset = rob_idx_t'(slot) - base;
    return RobCountW'(offset);
  endfunction

  // Bursts by id
  logic [NumIds-1:0] busy_q, busy_d, sent_q, sent_d;
  rob_idx_t base_q[NumIds];
  rob_idx_t base_d[NumIds];
  logic [BEAT_W-1:0] len_q[NumIds];
  logic [BEAT_W-1:0] len_d[NumIds];
  logic [BEAT_W-1:0] taken_q[NumIds];
  logic [BEAT_W-1:0] taken_d[NumIds];
  logic [BEAT_W-1:0] written_q[NumIds];
  logic [BEAT_W-1:0] written_d[NumIds];
  logic [LSU_INSN_W-1:0] entry_q[NumIds];
  logic [LSU_INSN_W-1:0] entry_d[NumIds];

  // Buffer slots, reserved and owed a beat or written and not yet drained
  logic [ROB_DEPTH-1:0] owed_q, owed_d, filled_q, filled_d;
  rob_idx_t head_q, head_d, tail_q, tail_d;
  logic [RobCountW-1:0] used_q, used_d;

  // Beat between the R channel and the buffer
  logic pending_q;
  logic [AXI_ID_W-1:0] pending_id_q;
  logic pending_last_q;

  logic ar_fire, r_fire;
  rob_idx_t write_expected;

  assign ar_fire = axi_ar_valid_o && axi_ar_ready_i;
  assign r_fire = axi_r_valid_i && axi_r_ready_o;
  assign write_expected = base_q[pending_id_q] + rob_idx_t'(written_q[pending_id_q]);

  always_comb begin
    busy_d = busy_q;
    sent_d = sent_q;
    base_d = base_q;
    len_d = len_q;
    taken_d = taken_q;
    written_d = written_q;
    entry_d = entry_q;
    owed_d = owed_q;
    filled_d = filled_q;
    head_d = head_q;
    tail_d = tail_q;
    used_d = used_q;

    if (rob_write_o && pending_q) begin
      owed_d[rob_write_index_o] = 1'b0;
      filled_d[rob_write_index_o] = 1'b1;
      written_d[pending_id_q] = written_q[pending_id_q] + 1'b1;
      if (pending_last_q) begin
        busy_d[pending_id_q] = 1'b0;
        sent_d[pending_id_q] = 1'b0;
      end
    end

    if (r_fire) taken_d[axi_r_i.id] = taken_q[axi_r_i.id] + 1'b1;
    if (ar_fire) sent_d[axi_ar_o.id] = 1'b1;

    if (rob_pop_i) begin
      filled_d[head_q] = 1'b0;
      head_d = head_q + 1'b1;
    end

    if (ar_issue) begin
      busy_d[free_id] = 1'b1;
      sent_d[free_id] = 1'b0;
      base_d[free_id] = tail_q;
      len_d[free_id] = ar_len;
      taken_d[free_id] = '0;
      written_d[free_id] = '0;
      entry_d[free_id] = ar_entry;
      for (int slot = 0; slot < ROB_DEPTH; slot++) begin
        if (distance(slot, tail_q) < RobCountW'(ar_len)) owed_d[slot] = 1'b1;
      end
      tail_d = tail_q + rob_idx_t'(ar_len);
    end

    used_d = used_q + (ar_issue ? RobCountW'(ar_len) : '0) - RobCountW'(rob_pop_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      sent_q <= '0;
      owed_q <= '0;
      filled_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      used_q <= '0;
      pending_q <= 1'b0;
      for (int id = 0; id < NumIds; id++) begin
        taken_q[id] <= '0;
        written_q[id] <= '0;
      end
    end else begin
      busy_q <= busy_d;
      sent_q <= sent_d;
      owed_q <= owed_d;
      filled_q <= filled_d;
      head_q <= head_d;
      tail_q <= tail_d;
      used_q <= used_d;
      pending_q <= r_fire;
      taken_q <= taken_d;
      written_q <= written_d;
    end
  end

  always_ff @(posedge clk_i) begin
    base_q <= base_d;
    len_q <= len_d;
    entry_q <= entry_d;
    if (r_fire) begin
      pending_id_q <= axi_r_i.id;
      pending_last_q <= axi_r_i.last;
    end
  end

  // Ids and bursts
  `MVU_PROVE(IssueOnFreeId, ar_issue, !busy_q[free_id], clk_i, rst_ni)
  `MVU_PROVE(IssueIntoRoom, ar_issue, used_q + RobCountW'(ar_len) <= RobCountW'(ROB_DEPTH) &&
             ar_len != '0 && ar_len <= BEAT_W'(MAX_BEATS), clk_i, rst_ni)
  `MVU_PROVE(LengthOfIssuedBurst, axi_ar_valid_o, busy_q[axi_ar_o.id] && !sent_q[axi_ar_o.id] &&
             BEAT_W'(axi_ar_o.len) + 1'b1 == len_q[axi_ar_o.id], clk_i, rst_ni)

  // Beats
  `MVU_PROVE(EveryBeatWritten, 1'b1, rob_write_o == pending_q, clk_i, rst_ni)
  `MVU_PROVE(BeatInBurstOrder, rob_write_o, rob_write_index_o == write_expected, clk_i, rst_ni)
  `MVU_PROVE(BeatOfBurstEntry, rob_write_o, rob_write_entry_o == entry_q[pending_id_q], clk_i,
             rst_ni)
  `MVU_PROVE(BeatIntoOwedSlot, rob_write_o, owed_q[rob_write_index_o] &&
             !filled_q[rob_write_index_o], clk_i, rst_ni)

  // Every owed slot belongs to exactly one burst in flight, and filled and
  // owed slots together make up the reserved space
  logic [RobCountW-1:0] owed_count, filled_count;
  logic [ROB_DEPTH-1:0] window, claimed, claimed_twice;

  always_comb begin
    owed_count = '0;
    filled_count = '0;
    claimed = '0;
    claimed_twice = '0;
    for (int slot = 0; slot < ROB_DEPTH; slot++) begin
      owed_count += RobCountW'(owed_q[slot]);
      filled_count += RobCountW'(filled_q[slot]);
      window[slot] = distance(slot, head_q) < used_q;
      for (int id = 0; id < NumIds; id++) begin
        if (busy_q[id] && distance(slot, base_q[id]) >= RobCountW'(written_q[id]) &&
            distance(slot, base_q[id]) < RobCountW'(len_q[id])) begin
          claimed_twice[slot] |= claimed[slot];
          claimed[slot] = 1'b1;
        end
      end
    end
  end

  `MVU_PROVE(NothingLost, 1'b1, claimed == owed_q && claimed_twice == '0, clk_i, rst_ni)
  `MVU_PROVE(SlotsInWindow, 1'b1, (owed_q & filled_q) == '0 && (owed_q | filled_q) == window &&
             owed_count + filled_count == used_q && used_q <= RobCountW'(ROB_DEPTH) &&
             tail_q == head_q + rob_idx_t'(used_q), clk_i, rst_ni)

  // The R channel returns beats only of bursts that were sent, with last on
  // the burst's final beat, and the merge drains only written slots
  `MVU_ASSUME(BeatOfSentBurst, r_fire, sent_q[axi_r_i.id] && busy_q[axi_r_i.id] &&
              taken_q[axi_r_i.id] < len_q[axi_r_i.id] &&
              axi_r_i.last == (taken_q[axi_r_i.id] + 1'b1 == len_q[axi_r_i.id]), clk_i, rst_ni)
  `MVU_ASSUME(DrainOfFilledSlot, rob_pop_i, filled_q[head_q], clk_i, rst_ni)

  // Model and id table agree
  logic [NumIds-1:0] id_mismatch, count_wrong;

  always_comb begin
    for (int id = 0; id < NumIds; id++) begin
      id_mismatch[id] = busy_q[id] && (id_next_q[id] != base_q[id] + rob_idx_t'(written_q[id]) ||
          id_count_q[id] != IdCountW'(written_q[id]) || id_len_q[id] != len_q[id] ||
          id_entry_q[id] != entry_q[id]);
      count_wrong[id] = busy_q[id] && (taken_q[id] > len_q[id] || written_q[id] >= len_q[id] ||
          taken_q[id] != written_q[id] + BEAT_W'(pending_q && pending_id_q == AXI_ID_W'(id)) ||
          len_q[id] == '0 || len_q[id] > BEAT_W'(MAX_BEATS) ||
          (!sent_q[id] && taken_q[id] != '0) ||
          (sent_q[id] == (axi_ar_valid_o && axi_ar_o.id == AXI_ID_W'(id))));
    end
  end

  `MVU_PROVE(IdsMatch, 1'b1, id_busy_q == busy_q && id_mismatch == '0 && count_wrong == '0,
             clk_i, rst_ni)
  `MVU_PROVE(SpaceMatches, 1'b1, rob_tail_q == tail_q && rob_used_q == used_q, clk_i, rst_ni)
  `MVU_PROVE(BeatStageMatches, 1'b1, r_beat == pending_q &&
             (!pending_q || (beat_id_q == pending_id_q && beat_last_q == pending_last_q &&
                             busy_q[pending_id_q] && sent_q[pending_id_q] &&
                             pending_last_q == (written_q[pending_id_q] + 1'b1 == len_q[pending_id_q]))),
             clk_i, rst_ni)
  `MVU_PROVE(BurstRestAligned, ar_started_q, ar_next_q[4:0] == '0 && ar_left_q != '0, clk_i, rst_ni)
  `MVU_PROVE(SentOnlyBusy, 1'b1, (sent_q & ~busy_q) == '0 &&
             (!axi_ar_valid_o || busy_q[axi_ar_o.id]), clk_i, rst_ni)

  `MVU_WITNESS(BurstsInterleave, rob_write_o && r_fire && axi_r_i.id != pending_id_q, clk_i, rst_ni)
  `MVU_WITNESS(BufferWraps, rob_write_o && rob_write_index_o < head_q && filled_q != '0, clk_i,
               rst_ni)

endmodule
