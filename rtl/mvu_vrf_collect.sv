// Operand collection for one requester. Accepted requests wait in a row of
// positions, oldest first, and each operand walks the positions with its own
// pointer, so it can read ahead of the others by the depth of its queue. A
// position is pushed to the unit, with its mask window and WAR release, once
// every operand has passed it.
`include "mvu_assert.svh"

module mvu_vrf_collect
  import mvu_pkg::*;
#(
  localparam int unsigned NumOpnds = 3,
  // Row of the requester table, operands in the order c, b, a. The defaults
  // are sized, because Verilator 5.052 takes an override of 1 for a default
  // of '1.
  parameter logic [NumOpnds-1:0] READS = {NumOpnds{1'b1}},
  parameter logic [NumOpnds-1:0][1:0] MAX_RATIO = {NumOpnds{2'd3}},
  parameter logic [NumOpnds-1:0][2:0] DEPTH = {NumOpnds{3'd2}},
  // Operands copying from own queue
  parameter logic [NumOpnds-1:0] COPY = {NumOpnds{1'b0}},
  parameter bit MASK = 1'b1,
  localparam int unsigned NumRead = 32'(READS[0]) + 32'(READS[1]) + 32'(READS[2]),
  // Operands leave packed, read operands only, because constant fields on a
  // module boundary cost a buffer per bit in hierarchical synthesis
  localparam int unsigned DataW = (NumRead > 0) ? NumRead * GROUP_W : 1
) (
  input logic   clk_i,
  input logic   rst_ni,
  input flush_t flush_i,

  // Approved requests
  input  logic    rq_valid_i,
  output logic    rq_ready_o,
  input  op_req_t rq_i,

  // Operand arbiter
  output logic [     SLOT_W-1:0] head_slot_o,
  output logic [   NumOpnds-1:0] need_o,
  output logic [   NumOpnds-1:0] yield_o,
  output logic [GROUP_IDX_W-1:0] need_group_o[NumOpnds],
  input  logic [   NumOpnds-1:0] grant_i,

  // Bank read data and v0. A row without operands leaves the bank data unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [GROUP_W-1:0] bank_data_i[NUM_BANKS],
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [   VLEN-1:0] v0_i,

  // Bank writes, which make a held copy stale. Rows without copies leave
  // them unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [  NUM_BANKS-1:0] wr_en_i,
  input logic [GROUP_IDX_W-1:0] wr_group_i[NUM_BANKS],
  /* verilator lint_on UNUSEDSIGNAL */

  // Operand queue and releases
  output logic                       opnd_valid_o,
  input  logic                       opnd_ready_i,
  output logic     [     SLOT_W-1:0] opnd_slot_o,
  output logic     [      CTX_W-1:0] opnd_ctx_o,
  output logic     [      DataW-1:0] opnd_data_o,
  output logic     [MASK_STEP_W-1:0] opnd_mask_o,
  output rd_done_t                   rd_done_o
);

  // Queue sizes of the row
  function automatic int unsigned deepest();
    int unsigned depth = 2;
    for (int opnd = 0; opnd < NumOpnds; opnd++) begin
      if (READS[opnd] && 32'(DEPTH[opnd]) > depth) depth = 32'(DEPTH[opnd]);
    end
    return depth;
  endfunction

  function automatic int unsigned shallowest(input int unsigned none);
    int unsigned depth = none;
    for (int opnd = 0; opnd < NumOpnds; opnd++) begin
      if (READS[opnd] && 32'(DEPTH[opnd]) < depth) depth = 32'(DEPTH[opnd]);
    end
    return depth;
  endfunction

  // One position more than the deepest operand queue, so a request can be taken
  // every cycle while rq_ready is registered.
  localparam int unsigned Positions = deepest() + 1;
  localparam int unsigned PosW = $clog2(Positions + 1);
  // Mask depth, shallowest queue
  localparam int unsigned MaskDepth = shallowest(Positions);
  localparam int unsigned KeyW = PosW + 2;
  // Copy sources
  localparam int unsigned CopySources = 2;
  localparam int unsigned CopyDataW = (COPY != '0) ? GROUP_W : 1;
  localparam int unsigned GroupShift = $clog2(GROUP_W);
  localparam int unsigned NumMaskWords = VLEN / MASK_STEP_W;
  localparam int unsigned MaskWordShift = $clog2(MASK_STEP_W);
  localparam int unsigned NumNibbles = MASK_STEP_W / 4;

  function automatic logic slot_flushed(input logic [SLOT_W-1:0] slot);
    return flush_i.valid && flush_i.slots[slot];
  endfunction

  // Only the selectors of the request are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic opnd_sel_t sel_of(input op_req_t req, input int unsigned opnd);
    return (opnd == 0) ? req.a : (opnd == 1) ? req.b : req.c;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Positions. The destination fields are the sequencer's and the
  // selectors of operands outside the row are never read, so synthesis
  // keeps only what the row uses.
  /* verilator lint_off UNUSEDSIGNAL */
  op_req_t                     pos_req_q      [Positions];
  op_req_t                     vis_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [  Positions-1:0] dead_d;
  logic      [  Positions-1:0] dead_q;
  logic      [  Positions-1:0] flushed;
  logic      [  Positions-1:0] load_at;
  logic      [       PosW-1:0] occ_d;
  logic      [       PosW-1:0] occ_q;
  logic      [       PosW-1:0] vis_d;
  logic      [       PosW-1:0] vis_q;
  logic      [       PosW-1:0] vis_at;

  logic                        rq_ready_d;
  logic                        rq_ready_q;
  logic                        opnd_valid_d;
  logic                        opnd_valid_q;
  logic                        stall_q;
  logic                        accept;
  logic                        pop;
  logic                        push;
  logic                        push_live;

  // Operand walkers. Operands outside the row leave their bits unused.
  logic      [       PosW-1:0] ptr            [ NumOpnds];
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [   NumOpnds-1:0] present;
  logic      [   NumOpnds-1:0] live;
  logic      [   NumOpnds-1:0] wants_read;
  logic      [   NumOpnds-1:0] copy_hit;
  logic      [   NumOpnds-1:0] copy;
  logic      [   NumOpnds-1:0] room_bid;
  logic      [   NumOpnds-1:0] handled;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [   NumOpnds-1:0] room;
  logic      [   NumOpnds-1:0] candidate;
  logic      [   NumOpnds-1:0] passed;
  opnd_sel_t                   walk_sel       [ NumOpnds];
  logic      [ BANK_IDX_W-1:0] walk_bank      [ NumOpnds];
  logic      [       KeyW-1:0] walk_key       [ NumOpnds];
  logic      [       KeyW+1:0] rank           [ NumOpnds];
  logic      [   NumOpnds-1:0] below          [ NumOpnds];
  logic      [   NumOpnds-1:0] same_group     [ NumOpnds];

  // Operand data and mask
  logic      [   NumOpnds-1:0] fill;
  logic      [   NumOpnds-1:0] clear;
  logic      [       PosW-1:0] fill_pos       [ NumOpnds];
  // Rows without copies leave the copy controls unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [       PosW-1:0] pass_pos       [ NumOpnds];
  logic      [CopySources-1:0] copy_from      [ NumOpnds];
  /* verilator lint_on UNUSEDSIGNAL */
  // Rows without copies leave the copied data unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [CopyDataW-1:0]   copy_data;
  /* verilator lint_on UNUSEDSIGNAL */
  // Rows without operands leave the fill data unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [    GROUP_W-1:0] fill_data      [ NumOpnds];
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [      DataW-1:0] fill_packed;
  logic      [MASK_STEP_W-1:0] push_mask;
  logic      [       PosW-1:0] push_pos;
  logic      [ NUM_GROUPS-1:0] release_groups;

  assign accept = rq_valid_i && rq_ready_q;

  assign pop = vis_q != '0 && (dead_q[0] || opnd_ready_i);

  always_comb begin
    for (int pos = 0; pos < Positions; pos++) begin
      flushed[pos] = dead_q[pos] || slot_flushed(pos_req_q[pos].slot);
      load_at[pos] = accept && 32'(occ_q) == pos + 32'(pop);
    end
  end

  // Operand walkers. The unit's opnd_ready arrives late, so bids count on the
  // head leaving and a grant that finds no room is dropped. A position flushed
  // in this cycle may still take its read because the flush is kept off the bid
  // path for timing, and the data goes to a dead entry.
  for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_walk
    if (READS[opnd]) begin : g_read
      localparam logic [PosW-1:0] Depth = PosW'(DEPTH[opnd]);
      logic [PosW-1:0] ptr_q;
      logic [PosW-1:0] at;
      logic            stored;

      assign ptr[opnd] = ptr_q;
      assign at = ptr_q;
      assign stored = at < occ_q;
      assign walk_sel[opnd] = stored ? sel_of(pos_req_q[at], opnd) : sel_of(rq_i, opnd);
      assign present[opnd] = stored || (at == occ_q && accept);
      assign live[opnd] = stored ? !dead_q[at] : 1'b1;
      assign wants_read[opnd] = present[opnd] && live[opnd] && walk_sel[opnd].valid &&
          walk_sel[opnd].read;
      assign room[opnd] = at < Depth || pop;
      assign room_bid[opnd] = at < Depth || vis_q != '0;
      assign candidate[opnd] = wants_read[opnd] && !copy_hit[opnd] && room_bid[opnd];
      assign walk_bank[opnd] = bank_of(walk_sel[opnd].group);
      assign walk_key[opnd] = KeyW'({at, 1'b0}) + (walk_sel[opnd].group[0] ? KeyW'(0) : KeyW'(3));
      assign handled[opnd] = present[opnd] && room[opnd] &&
          (!wants_read[opnd] || copy_hit[opnd] || grant_i[opnd]);
      assign copy[opnd] = handled[opnd] && copy_hit[opnd];
      assign pass_pos[opnd] = at - PosW'(pop);
      assign yield_o[opnd] = stall_q && at == Depth;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ptr_q <= '0;
        end else begin
          ptr_q <= handled[opnd] ? at + PosW'(1) - PosW'(pop) : at - PosW'(pop);
        end
      end

      `MVU_ASSERT(WalkerInQueue, ptr_q <= Depth && ptr_q <= occ_q, clk_i, rst_ni)
      `MVU_ASSERT(GrantOnlyWithRoom, grant_i[opnd] |-> room_bid[opnd], clk_i, rst_ni)
    end else begin : g_absent
      assign ptr[opnd] = '0;
      assign walk_sel[opnd] = '0;
      assign present[opnd] = 1'b0;
      assign live[opnd] = 1'b0;
      assign wants_read[opnd] = 1'b0;
      assign room[opnd] = 1'b0;
      assign room_bid[opnd] = 1'b0;
      assign candidate[opnd] = 1'b0;
      assign walk_bank[opnd] = '0;
      assign walk_key[opnd] = '0;
      assign handled[opnd] = 1'b0;
      assign copy_hit[opnd] = 1'b0;
      assign copy[opnd] = 1'b0;
      assign pass_pos[opnd] = '0;
      assign yield_o[opnd] = 1'b0;
    end
  end

  // Own bank conflicts. Only the group of the lowest key bids on a shared bank,
  // and every operand that names it shares the read. A key is twice the
  // position plus three on the first group of a register, with the operand
  // index below, so the order holds among three walkers too.
  always_comb begin
    for (int opnd = 0; opnd < NumOpnds; opnd++) begin
      rank[opnd] = {walk_key[opnd], 2'(opnd)};
    end
    for (int opnd = 0; opnd < NumOpnds; opnd++) begin
      for (int other = 0; other < NumOpnds; other++) begin
        below[opnd][other] = candidate[opnd] && rank[opnd] < rank[other];
        same_group[opnd][other] = walk_sel[opnd].group == walk_sel[other].group;
      end
    end
    for (int opnd = 0; opnd < NumOpnds; opnd++) begin
      need_o[opnd] = candidate[opnd];
      need_group_o[opnd] = walk_sel[opnd].group;
      for (int other = 0; other < NumOpnds; other++) begin
        // Bank kept by lower rank
        logic kept;
        kept = 1'b0;
        for (int mate = 0; mate < NumOpnds; mate++) begin
          kept |= (mate == opnd || same_group[mate][opnd]) && below[mate][other];
        end
        if (other != opnd && candidate[other] && walk_bank[other] == walk_bank[opnd] &&
            !same_group[other][opnd] && !kept) begin
          need_o[opnd] = 1'b0;
        end
      end
    end
  end

  // Push once every walker passed
  always_comb begin
    for (int opnd = 0; opnd < NumOpnds; opnd++) begin
      passed[opnd] = !READS[opnd] || ptr[opnd] > vis_q;
    end
  end

  // Operand-free rows show any position
  assign vis_at      = vis_q < PosW'(Positions) ? vis_q : '0;
  assign push        = vis_q < occ_q && passed == '1;
  assign vis_req     = pos_req_q[vis_at];
  assign push_live   = push && !dead_q[vis_at] && !slot_flushed(vis_req.slot);
  assign push_pos    = vis_q - PosW'(pop);

  // Oldest step still collecting bids
  assign head_slot_o = vis_q < occ_q ? vis_req.slot : rq_i.slot;

  // Position shift and intake
  always_comb begin
    for (int pos = 0; pos < Positions; pos++) begin
      if (pop && pos + 1 < Positions) begin
        dead_d[pos] = flushed[(pos+1)%Positions];
      end else begin
        dead_d[pos] = flushed[pos];
      end
    end
    dead_d = (dead_d & ~load_at) | (load_at & {Positions{slot_flushed(rq_i.slot)}});
  end

  assign occ_d      = occ_q + PosW'(accept) - PosW'(pop);
  assign vis_d      = vis_q + PosW'(push) - PosW'(pop);
  assign rq_ready_d = 32'(occ_d) < Positions;

  // The operand valid is registered because every unit takes it deep into its
  // pipeline control.
  assign opnd_valid_d = vis_d != '0 && !dead_d[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q        <= '0;
      vis_q        <= '0;
      dead_q       <= '0;
      rq_ready_q   <= 1'b0;
      opnd_valid_q <= 1'b0;
      stall_q      <= 1'b0;
    end else begin
      occ_q        <= occ_d;
      vis_q        <= vis_d;
      dead_q       <= dead_d;
      rq_ready_q   <= rq_ready_d;
      opnd_valid_q <= opnd_valid_d;
      stall_q      <= opnd_valid_o && !opnd_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pos = 0; pos < Positions; pos++) begin
      if (load_at[pos]) begin
        pos_req_q[pos] <= rq_i;
      end else if (pop && pos + 1 < Positions) begin
        pos_req_q[pos] <= pos_req_q[(pos+1)%Positions];
      end
    end
  end

  assign rq_ready_o = rq_ready_q;

  // Operand fills
  for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_fill
    if (READS[opnd]) begin : g_read
      logic                 fill_q;
      logic                 fill_read_q;
      logic                 fill_zero_q;
      logic [NUM_BANKS-1:0] fill_bank_q;
      logic [  GROUP_W-1:0] bank_raw;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          fill_q <= 1'b0;
        end else begin
          fill_q <= handled[opnd];
        end
      end

      // Taken every cycle and used only after a pass to keep the grant off
      // their inputs.
      always_ff @(posedge clk_i) begin
        fill_read_q <= wants_read[opnd] && !copy_hit[opnd];
        fill_zero_q <= !live[opnd] || !walk_sel[opnd].valid;
        fill_bank_q <= NUM_BANKS'(1) << walk_bank[opnd];
      end

      always_comb begin
        bank_raw = '0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          bank_raw |= fill_bank_q[bank] ? bank_data_i[bank] : '0;
        end
      end

      // Copies. A walker takes its group from one of the two oldest entries of
      // its own queue when that entry holds a plain read of it, so a vs2 shared
      // by a kernel stops reading the banks at LMUL 2 and below. An entry turns
      // stale at any bank write of its group from the cycle of its read on,
      // because the bank returns the old word when both meet.
      if (COPY[opnd]) begin : g_copy
        localparam int unsigned Depth = 32'(DEPTH[opnd]);

        logic [Depth-1:0] held_q;
        logic [Depth-1:0] held_d;
        logic [Depth-1:0] stale_q;
        logic [Depth-1:0] stale_d;
        logic [Depth-1:0] written;
        logic             walk_written;
        logic             fill_plain_q;
        logic             fill_copy_q;
        logic [CopySources-1:0] source;

        always_ff @(posedge clk_i) begin
          fill_plain_q <= walk_sel[opnd].ratio == 2'd0;
          fill_copy_q  <= copy_hit[opnd];
        end

        always_comb begin
          walk_written = 1'b0;
          for (int bank = 0; bank < NUM_BANKS; bank++) begin
            walk_written |= wr_en_i[bank] && wr_group_i[bank] == walk_sel[opnd].group;
          end
          for (int pos = 0; pos < Depth; pos++) begin
            written[pos] = 1'b0;
            for (int bank = 0; bank < NUM_BANKS; bank++) begin
              written[pos] |= wr_en_i[bank] &&
                  wr_group_i[bank] == sel_of(pos_req_q[pos], opnd).group;
            end
          end
        end

        always_comb begin
          for (int pos = 0; pos < CopySources; pos++) begin
            source[pos] = held_q[pos] && !stale_q[pos] &&
                sel_of(pos_req_q[pos], opnd).group == walk_sel[opnd].group;
          end
        end

        assign copy_hit[opnd] = wants_read[opnd] && walk_sel[opnd].ratio == 2'd0 && source != '0;
        assign copy_from[opnd] = source;

        // Marks follow the entries
        always_comb begin
          for (int pos = 0; pos < Depth; pos++) begin
            if (pop) begin
              held_d[pos]  = pos + 1 < Depth ? held_q[(pos+1)%Depth] : 1'b0;
              stale_d[pos] = pos + 1 < Depth ? stale_q[(pos+1)%Depth] || written[(pos+1)%Depth] :
                  1'b0;
            end else begin
              held_d[pos]  = held_q[pos];
              stale_d[pos] = stale_q[pos] || written[pos];
            end
          end
          for (int pos = 0; pos < Depth; pos++) begin
            if (fill_q && 32'(fill_pos[opnd]) == pos) begin
              held_d[pos] = (fill_read_q || fill_copy_q) && !fill_zero_q && fill_plain_q;
            end
            if (handled[opnd] && 32'(pass_pos[opnd]) == pos) begin
              held_d[pos]  = 1'b0;
              stale_d[pos] = walk_written;
            end
          end
        end

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            held_q  <= '0;
            stale_q <= '0;
          end else begin
            held_q  <= held_d;
            stale_q <= stale_d;
          end
        end

        `MVU_ASSERT_INIT(CopySpread, MAX_RATIO[opnd] != 2'd0 && Depth >= CopySources)
        `MVU_ASSERT(HeldBelowWalker, (held_q >> ptr[opnd]) == '0, clk_i, rst_ni)
      end else begin : g_no_copy
        assign copy_hit[opnd]  = 1'b0;
        assign copy_from[opnd] = '0;
      end

      // Filled entry passed last cycle
      assign fill_pos[opnd] = ptr[opnd] - PosW'(1) - PosW'(pop);
      assign clear[opnd] = fill_q && fill_zero_q;

      if (MAX_RATIO[opnd] != 2'd0) begin : g_spread
        logic  [GROUP_W-1:0] reuse_q;
        logic  [GROUP_W-1:0] raw;
        vsew_e               eew_q;
        logic  [        1:0] ratio_q;
        logic  [        2:0] part_q;
        logic                sext_q;

        always_ff @(posedge clk_i) begin
          eew_q   <= walk_sel[opnd].eew;
          ratio_q <= walk_sel[opnd].ratio;
          part_q  <= walk_sel[opnd].part;
          sext_q  <= walk_sel[opnd].sext;
          if (copy[opnd]) begin
            reuse_q <= GROUP_W'(copy_data);
          end else if (fill_q && fill_read_q) begin
            reuse_q <= bank_raw;
          end
        end

        assign raw = fill_read_q ? bank_raw : reuse_q;
        assign fill[opnd] = fill_q && !fill_zero_q;

        mvu_vrf_spread #(
          .MAX_RATIO(int'(MAX_RATIO[opnd]))
        ) u_spread (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .valid_i (fill[opnd]),
          .eew_i   (eew_q),
          .ratio_i (ratio_q),
          .part_i  (part_q),
          .sext_i  (sext_q),
          .group_i (raw),
          .spread_o(fill_data[opnd])
        );
      end else begin : g_plain
        assign fill[opnd] = fill_q && !fill_zero_q;
        assign fill_data[opnd] = bank_raw;

        `MVU_ASSERT(PlainFillIsRead, fill[opnd] |-> fill_read_q, clk_i, rst_ni)
      end

      `MVU_ASSERT(FillBelowHead, fill_q |-> ptr[opnd] > PosW'(pop), clk_i, rst_ni)
    end else begin : g_absent
      assign fill[opnd] = 1'b0;
      assign clear[opnd] = 1'b0;
      assign fill_pos[opnd] = '0;
      assign fill_data[opnd] = '0;
      assign copy_from[opnd] = '0;
    end
  end

  // Mask window from v0, taken at push. The base is a multiple of four, and the
  // window runs to the end of its 32-element block with zeros after that.
  if (MASK) begin : g_mask
    logic [NumMaskWords-1:0] word_sel;
    logic [  NumNibbles-1:0] nibble_sel;
    logic [ MASK_STEP_W-1:0] word;

    always_comb begin
      word_sel = vis_req.mask_valid ?
          NumMaskWords'(1) << vis_req.mask_base[ELEM_IDX_W-1:MaskWordShift] : '0;
      nibble_sel = NumNibbles'(1) << vis_req.mask_base[MaskWordShift-1:2];
      word = '0;
      for (int index = 0; index < NumMaskWords; index++) begin
        word |= word_sel[index] ? v0_i[index*MASK_STEP_W+:MASK_STEP_W] : '0;
      end
      push_mask = '0;
      for (int nibble = 0; nibble < NumNibbles; nibble++) begin
        push_mask |= nibble_sel[nibble] ? word >> (4 * nibble) : '0;
      end
    end
  end else begin : g_no_mask
    assign push_mask = '0;
  end

  // Releases of last reads
  always_comb begin
    release_groups = '0;
    for (int opnd = 0; opnd < NumOpnds; opnd++) begin
      if (READS[opnd] && sel_of(vis_req, opnd).valid && sel_of(vis_req, opnd).last) begin
        release_groups[sel_of(vis_req, opnd).group] = 1'b1;
      end
    end
    if (MASK && vis_req.mask_valid && vis_req.mask_last) begin
      release_groups[GROUP_IDX_W'(vis_req.mask_base>>GroupShift)] = 1'b1;
    end
  end

  // Releases are registered and leave in the cycle after the push. The beat of
  // that position cannot leave earlier because its valid is registered too.
  logic                  release_valid_q;
  logic [    SLOT_W-1:0] release_slot_q;
  logic [NUM_GROUPS-1:0] release_groups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= push_live && release_groups != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    release_slot_q   <= vis_req.slot;
    release_groups_q <= release_groups;
  end

  assign rd_done_o.valid = release_valid_q;
  assign rd_done_o.slot = release_slot_q;
  assign rd_done_o.release_groups = release_groups_q;

  // Read operands, order a, b, c
  if (NumRead == 0) begin : g_no_data
    assign fill_packed = '0;
  end

  for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_pack
    if (READS[opnd]) begin : g_read
      localparam int unsigned Offset = (opnd > 0 ? 32'(READS[0]) : 0) +
          (opnd > 1 ? 32'(READS[1]) : 0);
      assign fill_packed[Offset*GROUP_W+:GROUP_W] = fill_data[opnd];
    end
  end

  mvu_vrf_opq #(
    .READS     (READS),
    .DEPTH     (DEPTH),
    .COPY      (COPY),
    .COPY_SOURCES(CopySources),
    .MASK      (MASK),
    .MASK_DEPTH(MaskDepth),
    .POS_W     (PosW)
  ) u_opq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .fill_i     (fill),
    .clear_i    (clear),
    .fill_pos_i (fill_pos),
    .fill_data_i(fill_packed),
    .copy_from_i(copy_from),
    .copy_data_o(copy_data),
    .mask_i     (push && MASK),
    .mask_pos_i (push_pos),
    .mask_data_i(push_mask),
    .pop_i      (pop),
    .data_o     (opnd_data_o),
    .mask_o     (opnd_mask_o)
  );

  assign opnd_valid_o = opnd_valid_q;
  assign opnd_slot_o  = pos_req_q[0].slot;
  assign opnd_ctx_o   = pos_req_q[0].ctx;

  `MVU_ASSERT(OperandValidMatchesHead, opnd_valid_q == (vis_q != '0 && !dead_q[0]), clk_i, rst_ni)

  // Requests stay inside the row
  for (genvar opnd = 0; opnd < NumOpnds; opnd++) begin : g_row_check
    localparam logic [3:0] LegalRatios = ~(4'b1110 << MAX_RATIO[opnd]);

    // Only the use fields of the selector are checked against the row
    /* verilator lint_off UNUSEDSIGNAL */
    opnd_sel_t sel;
    /* verilator lint_on UNUSEDSIGNAL */
    assign sel = sel_of(rq_i, opnd);

    // Each check is built only where the row can fail it, so no property has a
    // constant consequent.
    if (!READS[opnd]) begin : g_absent
      `MVU_ASSERT(OperandInRow, !(accept && sel.valid), clk_i, rst_ni)
    end else begin : g_present
      `MVU_ASSERT(RatioInRow, accept && sel.valid |-> LegalRatios[sel.ratio], clk_i, rst_ni)
      `MVU_ASSERT_INIT(DepthLegal, DEPTH[opnd] >= 3'd2)
      if (MAX_RATIO[opnd] == 2'd0) begin : g_plain
        `MVU_ASSERT(ReuseOnlySpread, !(accept && sel.valid && !sel.read), clk_i, rst_ni)
      end
    end
  end

  `MVU_ASSERT(MaskInRow, accept |-> !rq_i.mask_valid || MASK, clk_i, rst_ni)
  `MVU_ASSERT(MaskBaseAligned, accept && rq_i.mask_valid |-> rq_i.mask_base[1:0] == 2'b00, clk_i,
              rst_ni)
  `MVU_ASSERT(AcceptWithRoom, accept |-> 32'(occ_q) < Positions, clk_i, rst_ni)
  `MVU_ASSERT(VisibleOccupied, vis_q <= occ_q, clk_i, rst_ni)
  `MVU_ASSERT(PushInMaskQueue, push |-> 32'(push_pos) < MaskDepth, clk_i, rst_ni)
  `MVU_ASSERT(YieldOnlyAfterStall, yield_o != '0 |-> stall_q, clk_i, rst_ni)
  `MVU_COVER(GrantDropped, (grant_i & ~room) != '0, clk_i, rst_ni)
  if (READS[1] && READS[2]) begin : g_read_ahead
    `MVU_COVER(ReadAhead, ptr[1] > ptr[2] + PosW'(1), clk_i, rst_ni)
  end
  // Withdrawn on slot flush
  `MVU_ASSERT(RequestStable, rq_valid_i && !rq_ready_o && !slot_flushed(rq_i.slot
                             ) |=> rq_valid_i && $stable(rq_i) || slot_flushed($past(rq_i.slot)),
              clk_i, rst_ni)

endmodule
