// Segmented FMA datapath of one lane, with one FP64, two FP32 or four FP16
// multiply-adds per cycle. Each element has its own first stage and its own
// rounding, while alignment, the final add, magnitude and normalization run on
// one 165-bit frame split into one, two or four sections by the destination
// format. A section is the sum window of its element (3P+6 bits, worked modulo
// its width), and a zero gap bit between sections takes the lower one's carry.
`include "mvu_assert.svh"

module mvu_fma_core
  import mvu_pkg::*;
  import mvu_fma_pkg::*;
(
    input  logic                   clk_i,
    input  fma_ctl_t               ctl_i,
    input  logic     [63:0]        m1_i,
    input  logic     [63:0]        m2_i,
    input  logic     [63:0]        add_i,
    input  logic     [ 1:0][105:0] prod_rows_i,
    output logic     [63:0]        result_o,
    output logic     [ 3:0][  4:0] flags_o
);

  localparam int unsigned FrameW = 165;
  localparam int unsigned NumElems = 7;
  localparam int unsigned NumModes = 3;
  localparam int unsigned NoElem = 15;
  localparam int unsigned ShiftW = 8;

  // Modes by destination format
  localparam logic [1:0] Mode64 = 2'd0;
  localparam logic [1:0] Mode32 = 2'd1;
  localparam logic [1:0] Mode16 = 2'd2;

  // fflags bits
  localparam int unsigned FlagNv = 4;
  localparam int unsigned FlagOf = 2;
  localparam int unsigned FlagUf = 1;
  localparam int unsigned FlagNx = 0;

  // Elements 0 for FP64, 1 and 2 for FP32, 3 to 6 for FP16
  function automatic int unsigned prec_of(input int unsigned elem);
    return (elem == 0) ? 53 : (elem < 3) ? 24 : 11;
  endfunction

  function automatic int unsigned mode_of(input int unsigned elem);
    return (elem == 0) ? 0 : (elem < 3) ? 1 : 2;
  endfunction

  function automatic int unsigned base_of(input int unsigned elem);
    return (elem == 0) ? 0 : (elem < 3) ? 80 * (elem - 1) : 41 * (elem - 3);
  endfunction

  function automatic int unsigned section_w(input int unsigned elem);
    return 3 * prec_of(elem) + 6;
  endfunction

  function automatic logic [NumModes-1:0][FrameW-1:0][3:0] elem_map();
    logic [NumModes-1:0][FrameW-1:0][3:0] map;
    for (int unsigned mode = 0; mode < NumModes; mode++) begin
      for (int unsigned index = 0; index < FrameW; index++) begin
        map[mode][index] = 4'(NoElem);
        for (int unsigned elem = 0; elem < NumElems; elem++) begin
          if (mode_of(
                  elem
              ) == mode && index >= base_of(
                  elem
              ) && index < base_of(
                  elem
              ) + section_w(
                  elem
              )) begin
            map[mode][index] = 4'(elem);
          end
        end
      end
    end
    return map;
  endfunction

  // Frame bit owners per mode
  localparam logic [NumModes-1:0][FrameW-1:0][3:0] ElemMap = elem_map();

  function automatic logic [1:0] mode_from(input vsew_e fmt);
    unique case (fmt)
      SEW_16:  return Mode16;
      SEW_32:  return Mode32;
      default: return Mode64;
    endcase
  endfunction

  function automatic logic round_up(input frm_e rm, input logic sign, input logic lsb,
                                    input logic guard, input logic sticky);
    unique case (rm)
      FRM_RNE: return guard && (sticky || lsb);
      FRM_RDN: return sign && (guard || sticky);
      FRM_RUP: return !sign && (guard || sticky);
      FRM_RMM: return guard;
      default: return 1'b0;
    endcase
  endfunction

  // Stage 1, front ends

  logic      [NumElems-1:0][      52:0] sig_c;
  logic      [NumElems-1:0][ShiftW-1:0] shamt;
  logic      [NumElems-1:0][       5:0] tz;
  fma_elem_t [NumElems-1:0]             s1_elem;

  for (genvar elem = 0; elem < NumElems; elem++) begin : g_front
    localparam int unsigned P = prec_of(elem);
    localparam int unsigned ShW = $clog2(3 * P + 5);
    localparam int unsigned TzW = $clog2(P + 1);
    localparam int unsigned SlotW = 64 >> mode_of(elem);
    localparam int unsigned Slot = (elem == 0) ? 0 : (elem < 3) ? elem - 1 : elem - 3;

    logic [  P-1:0] front_sig_c;
    logic [ShW-1:0] front_shamt;
    logic [TzW-1:0] front_tz;

    mvu_fma_front #(
        .P(P)
    ) u_front (
        .clk_i  (clk_i),
        .ctl_i  (ctl_i),
        .m1_i   (64'(m1_i[SlotW*Slot+:SlotW])),
        .m2_i   (64'(m2_i[SlotW*Slot+:SlotW])),
        .add_i  (64'(add_i[SlotW*Slot+:SlotW])),
        .sig_c_o(front_sig_c),
        .shamt_o(front_shamt),
        .tz_o   (front_tz),
        .elem_o (s1_elem[elem])
    );

    assign sig_c[elem] = 53'(front_sig_c);
    assign shamt[elem] = ShiftW'(front_shamt);
    assign tz[elem] = 6'(front_tz);
  end

  logic [1:0][105:0] s1_rows_q;
  logic [1:0] s1_mode_q;
  frm_e s1_rm_q;

  always_ff @(posedge clk_i) begin
    s1_rows_q <= prod_rows_i;
    s1_mode_q <= mode_from(ctl_i.fmt_dst);
    s1_rm_q   <= ctl_i.rm;
  end

  // Stage 2, align addends

  logic [NumElems-1:0][FrameW-1:0] addend_part;
  logic [NumElems-1:0][1:0][FrameW-1:0] prod_part;
  logic [NumElems-1:0] addend_sticky;
  logic [NumElems-1:0] elem_on;

  for (genvar elem = 0; elem < NumElems; elem++) begin : g_place
    localparam int unsigned P = prec_of(elem);
    localparam int unsigned Base = base_of(elem);
    localparam int unsigned ProdLow = (elem == 2) ? 58 : (elem > 2) ? 28 * (elem - 3) : 0;

    assign elem_on[elem] = (s1_mode_q == 2'(mode_of(elem)));
    assign addend_part[elem] = FrameW'(sig_c[elem][P-1:0]) << (Base + 2 * P + 4);
    for (genvar row = 0; row < 2; row++) begin : g_row
      assign prod_part[elem][row] = FrameW'(s1_rows_q[row][ProdLow+:2*P]) << (Base + 2);
    end

    // Addend sticky below the window
    assign addend_sticky[elem] = !s1_elem[elem].addend_off &&
        (shamt[elem] > ShiftW'(2 * P + 4)) &&
        ((ShiftW + 1)'(tz[elem]) < (ShiftW + 1)'(shamt[elem]) - (ShiftW + 1)'(2 * P + 4));
  end

  logic [FrameW-1:0] addend_aligned;
  logic [FrameW-1:0] addend_row;
  logic [1:0][FrameW-1:0] prod_placed;
  logic [FrameW-1:0] section_mask;
  logic [1:0][FrameW-1:0] sum_rows;

  logic [FrameW-1:0] addend_placed;

  always_comb begin
    logic [FrameW-1:0] level;

    level = '0;
    prod_placed = '0;
    for (int elem = 0; elem < NumElems; elem++) begin
      if (elem_on[elem]) begin
        level |= addend_part[elem];
        prod_placed[0] |= prod_part[elem][0];
        prod_placed[1] |= prod_part[elem][1];
      end
    end

    addend_placed = level;
  end

  // Right shift within each section
  logic [ShiftW:0][FrameW-1:0] align_level;
  assign align_level[0] = addend_placed;

  for (genvar step = 0; step < ShiftW; step++) begin : g_align
    for (genvar index = 0; index < FrameW; index++) begin : g_bit
      logic take, in_section;
      always_comb begin
        int unsigned elem;
        take = 1'b0;
        in_section = 1'b0;
        for (int mode = 0; mode < NumModes; mode++) begin
          elem = int'(ElemMap[mode][index]);
          if (s1_mode_q == 2'(mode) && elem != NoElem) begin
            take = shamt[elem][step];
            in_section = index + (1 << step) < base_of(elem) + section_w(elem);
          end
        end
      end
      if (index + (1 << step) < FrameW) begin : g_source
        assign align_level[step+1][index] = take ? in_section && align_level[step][index+(1<<step)] :
            align_level[step][index];
      end else begin : g_edge
        logic unused_edge;
        assign align_level[step+1][index] = !take && align_level[step][index];
        assign unused_edge = in_section;
      end
    end
  end

  assign addend_aligned = align_level[ShiftW];

  always_comb begin
    logic [FrameW-1:0] first_row;
    first_row = prod_placed[0];

    // Invert for a subtraction and put the +1 into a free low bit of a product row
    for (int index = 0; index < FrameW; index++) begin
      int unsigned elem;
      section_mask[index] = 1'b0;
      addend_row[index]   = 1'b0;
      for (int mode = 0; mode < NumModes; mode++) begin
        elem = int'(ElemMap[mode][index]);
        if (s1_mode_q == 2'(mode) && elem != NoElem) begin
          section_mask[index] = 1'b1;
          addend_row[index]   = addend_aligned[index] ^ s1_elem[elem].eff_sub;
          if (index == base_of(elem)) begin
            first_row[index] = s1_elem[elem].eff_sub && !addend_sticky[elem];
          end
        end
      end
    end

    sum_rows[0] = first_row ^ prod_placed[1] ^ addend_row;
    sum_rows[1] = (((first_row & prod_placed[1]) | (first_row & addend_row) |
                    (prod_placed[1] & addend_row)) << 1) & section_mask;
  end

  typedef struct packed {
    logic           sticky;
    logic           sign_prod;
    logic           eff_sub;
    logic           nan;
    logic infinite;
    logic           inf_sign;
    logic           invalid;
    logic           both_zero;
    fma_exp_t       exp;
  } mid_t;

  logic [1:0][FrameW-1:0] s2_rows_q;
  mid_t [NumElems-1:0] s2_elem_q;
  logic [1:0] s2_mode_q;
  frm_e s2_rm_q;

  always_ff @(posedge clk_i) begin
    s2_rows_q <= sum_rows;
    for (int elem = 0; elem < NumElems; elem++) begin
      s2_elem_q[elem].sticky <= addend_sticky[elem];
      s2_elem_q[elem].sign_prod <= s1_elem[elem].sign_prod;
      s2_elem_q[elem].eff_sub <= s1_elem[elem].eff_sub;
      s2_elem_q[elem].nan <= s1_elem[elem].nan;
      s2_elem_q[elem].infinite <= s1_elem[elem].infinite;
      s2_elem_q[elem].inf_sign <= s1_elem[elem].inf_sign;
      s2_elem_q[elem].invalid <= s1_elem[elem].invalid;
      s2_elem_q[elem].both_zero <= s1_elem[elem].both_zero;
      s2_elem_q[elem].exp <= s1_elem[elem].exp;
    end
    s2_mode_q <= s1_mode_q;
    s2_rm_q   <= s1_rm_q;
  end

  // Stage 3, carry-propagate add

  logic [FrameW-1:0] s3_sum_q;
  mid_t [NumElems-1:0] s3_elem_q;
  logic [1:0] s3_mode_q;
  frm_e s3_rm_q;

  always_ff @(posedge clk_i) begin
    s3_sum_q  <= s2_rows_q[0] + s2_rows_q[1];
    s3_elem_q <= s2_elem_q;
    s3_mode_q <= s2_mode_q;
    s3_rm_q   <= s2_rm_q;
  end

  // Stage 4, magnitude and sign. With an addend sticky bit the negation's +1
  // was left out, so a negative sum is only inverted and the sticky stands
  // for the fraction below.

  logic [NumElems-1:0] sum_negative;
  logic [  FrameW-1:0] magnitude;

  typedef struct packed {
    logic           sticky;
    logic           sign;
    logic           zero_sign;
    logic           nan;
    logic infinite;
    logic           inf_sign;
    logic           invalid;
    fma_exp_t       exp_base;
    fma_exp_t       sub_limit;
  } norm_t;

  norm_t [NumElems-1:0] norm_in;

  for (genvar elem = 0; elem < NumElems; elem++) begin : g_sign
    localparam int unsigned P = prec_of(elem);
    localparam fma_exp_t Emin = (P == 53) ? -1022 : (P == 24) ? -126 : -14;
    mid_t state;

    assign state = s3_elem_q[elem];
    assign sum_negative[elem] = s3_sum_q[base_of(elem)+section_w(elem)-1];

    always_comb begin
      norm_in[elem].sticky = state.sticky;
      norm_in[elem].sign = state.sign_prod ^ sum_negative[elem];
      norm_in[elem].zero_sign = (state.both_zero && !state.eff_sub) ? state.sign_prod :
          (s3_rm_q == FRM_RDN);
      norm_in[elem].nan = state.nan;
      norm_in[elem].infinite = state.infinite;
      norm_in[elem].inf_sign = state.inf_sign;
      norm_in[elem].invalid = state.invalid;
      norm_in[elem].exp_base = state.exp + fma_exp_t'(P + 4);
      norm_in[elem].sub_limit = state.exp + fma_exp_t'(P + 4) - Emin;
    end
  end

  always_comb begin
    logic [FrameW-1:0] keep, invert, increment;
    for (int index = 0; index < FrameW; index++) begin
      int unsigned elem;
      keep[index] = 1'b0;
      invert[index] = 1'b0;
      increment[index] = 1'b0;
      for (int mode = 0; mode < NumModes; mode++) begin
        elem = int'(ElemMap[mode][index]);
        if (s3_mode_q == 2'(mode) && elem != NoElem && index < base_of(
                elem
            ) + section_w(
                elem
            ) - 1) begin
          keep[index] = 1'b1;
          invert[index] = sum_negative[elem];
          increment[index] = (index == base_of(elem)) && sum_negative[elem] &&
              !s3_elem_q[elem].sticky;
        end
      end
    end
    magnitude = (((s3_sum_q & keep) ^ invert) + increment) & keep;
  end

  logic [FrameW-1:0] s4_mag_q;
  norm_t [NumElems-1:0] s4_elem_q;
  logic [1:0] s4_mode_q;
  frm_e s4_rm_q;

  always_ff @(posedge clk_i) begin
    s4_mag_q  <= magnitude;
    s4_elem_q <= norm_in;
    s4_mode_q <= s3_mode_q;
    s4_rm_q   <= s3_rm_q;
  end

  // Stage 5, normalize to emin

  logic [NumElems-1:0][ShiftW-1:0] norm_shift;
  logic [NumElems-1:0] below_range;
  logic [NumElems-1:0] mag_empty;

  for (genvar elem = 0; elem < NumElems; elem++) begin : g_count
    localparam int unsigned MagW = section_w(elem) - 1;
    localparam int unsigned LzW = $clog2(MagW + 1);

    logic [LzW-1:0] lead_zeros;
    norm_t state;

    assign state = s4_elem_q[elem];

    mvu_lzc #(
        .WIDTH(MagW)
    ) u_lzc (
        .data_i (s4_mag_q[base_of(elem)+:MagW]),
        .count_o(lead_zeros),
        .empty_o(mag_empty[elem])
    );

    logic unused_state;
    assign unused_state = ^{state.sticky, state.sign, state.zero_sign, state.nan, state.infinite,
                            state.inf_sign, state.invalid, state.exp_base};

    // Below half the smallest subnormal only a sticky bit is left
    assign below_range[elem] = state.sub_limit < 0;
    assign norm_shift[elem] = (fma_exp_t'(lead_zeros) <= state.sub_limit) ?
        ShiftW'(lead_zeros) : ShiftW'(state.sub_limit);
  end

  logic [ShiftW:0][FrameW-1:0] norm_level;
  logic [FrameW-1:0] normalized;
  assign norm_level[0] = s4_mag_q;

  for (genvar step = 0; step < ShiftW; step++) begin : g_norm
    for (genvar index = 0; index < FrameW; index++) begin : g_bit
      logic take, in_section;
      always_comb begin
        int unsigned elem;
        take = 1'b0;
        in_section = 1'b0;
        for (int mode = 0; mode < NumModes; mode++) begin
          elem = int'(ElemMap[mode][index]);
          if (s4_mode_q == 2'(mode) && elem != NoElem) begin
            take = norm_shift[elem][step];
            in_section = index >= base_of(elem) + (1 << step);
          end
        end
      end
      if (index >= (1 << step)) begin : g_source
        assign norm_level[step+1][index] = take ? in_section && norm_level[step][index-(1<<step)] :
            norm_level[step][index];
      end else begin : g_edge
        logic unused_edge;
        assign norm_level[step+1][index] = !take && norm_level[step][index];
        assign unused_edge = in_section;
      end
    end
  end

  assign normalized = norm_level[ShiftW];

  typedef struct packed {
    logic           sticky;
    logic           sign;
    logic           zero;
    logic           zero_sign;
    logic           nan;
    logic infinite;
    logic           inf_sign;
    logic           invalid;
    fma_exp_t       exp;
  } round_t;

  logic [NumElems-1:0][55:0] s5_top_q;
  round_t [NumElems-1:0] s5_elem_q;
  logic [1:0] s5_mode_q;
  frm_e s5_rm_q;

  for (genvar elem = 0; elem < NumElems; elem++) begin : g_top
    localparam int unsigned MagW = section_w(elem) - 1;
    localparam int unsigned TopW = prec_of(elem) + 3;
    localparam int unsigned Base = base_of(elem);

    norm_t state;
    logic  unused_limit;
    assign state = s4_elem_q[elem];
    assign unused_limit = ^state.sub_limit;

    always_ff @(posedge clk_i) begin
      if (below_range[elem]) begin
        s5_top_q[elem] <= '0;
        s5_elem_q[elem].sticky <= state.sticky || !mag_empty[elem];
        s5_elem_q[elem].exp <= state.exp_base;
      end else begin
        s5_top_q[elem] <= 56'(normalized[Base+MagW-1-:TopW]);
        s5_elem_q[elem].sticky <= state.sticky || (normalized[Base+:MagW-TopW] != '0);
        s5_elem_q[elem].exp <= state.exp_base - fma_exp_t'(norm_shift[elem]);
      end
      s5_elem_q[elem].sign <= state.sign;
      s5_elem_q[elem].zero <= mag_empty[elem] && !state.sticky;
      s5_elem_q[elem].zero_sign <= state.zero_sign;
      s5_elem_q[elem].nan <= state.nan;
      s5_elem_q[elem].infinite <= state.infinite;
      s5_elem_q[elem].inf_sign <= state.inf_sign;
      s5_elem_q[elem].invalid <= state.invalid;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_mode_q <= s4_mode_q;
    s5_rm_q   <= s4_rm_q;
  end

  // Stage 6, round and pack

  logic [NumElems-1:0][63:0] elem_result;
  logic [NumElems-1:0][ 4:0] elem_flags;

  for (genvar elem = 0; elem < NumElems; elem++) begin : g_round
    localparam int unsigned Prec = prec_of(elem);
    localparam int unsigned TopW = Prec + 3;
    localparam int unsigned ExpBits = (Prec == 53) ? 11 : (Prec == 24) ? 8 : 5;
    localparam int unsigned Width = 1 + ExpBits + Prec - 1;
    localparam int unsigned EW = $bits(fma_exp_t);
    localparam fma_exp_t Emin = (Prec == 53) ? -1022 : (Prec == 24) ? -126 : -14;

    round_t state;
    logic [TopW-1:0] top;
    frm_e rm;

    assign state = s5_elem_q[elem];
    assign top = s5_top_q[elem][TopW-1:0];
    assign rm = s5_rm_q;

    always_comb begin
      logic [Prec-1:0] mant;
      logic guard, guard_fine, sticky_fine, sticky, inexact, up, up_fine;
      logic overflow, tiny, to_inf;
      fma_exp_t exp_field;
      logic [EW+Prec-2:0] rounded;
      logic [Width-1:0] packed_value;

      mant = top[TopW-1-:Prec];
      guard = top[2];
      guard_fine = top[1];
      sticky_fine = state.sticky || top[0];
      sticky = guard_fine || sticky_fine;
      inexact = guard || sticky;
      up = round_up(rm, state.sign, mant[0], guard, sticky);
      up_fine = round_up(rm, state.sign, guard, guard_fine, sticky_fine);

      exp_field = mant[Prec-1] ? state.exp - Emin + fma_exp_t'(1) : '0;
      rounded = {exp_field, mant[Prec-2:0]} + (EW + Prec - 1)'(up);
      overflow = $signed(rounded[EW+Prec-2:Prec-1]) >= fma_exp_t'((1 << ExpBits) - 1);
      tiny = !mant[Prec-1] && !((&{mant[Prec-2:0], guard}) && up_fine);
      to_inf = (rm == FRM_RNE) || (rm == FRM_RMM) || ((rm == FRM_RDN) && state.sign) ||
          ((rm == FRM_RUP) && !state.sign);

      elem_flags[elem] = '0;
      if (state.nan) begin
        packed_value = {1'b0, {ExpBits{1'b1}}, 1'b1, (Prec - 2)'(0)};
        elem_flags[elem][FlagNv] = state.invalid;
      end else if (state.infinite) begin
        packed_value = {state.inf_sign, {ExpBits{1'b1}}, (Prec - 1)'(0)};
      end else if (state.zero) begin
        packed_value = {state.zero_sign, (Width - 1)'(0)};
      end else if (overflow) begin
        packed_value = to_inf ? {state.sign, {ExpBits{1'b1}}, (Prec - 1)'(0)} :
            {state.sign, {(ExpBits - 1) {1'b1}}, 1'b0, {(Prec - 1) {1'b1}}};
        elem_flags[elem][FlagOf] = 1'b1;
        elem_flags[elem][FlagNx] = 1'b1;
      end else begin
        packed_value = {state.sign, rounded[ExpBits+Prec-2:0]};
        elem_flags[elem][FlagUf] = tiny && inexact;
        elem_flags[elem][FlagNx] = inexact;
      end
      elem_result[elem] = 64'(packed_value);
    end
  end

  always_ff @(posedge clk_i) begin
    flags_o <= '0;
    unique case (s5_mode_q)
      Mode16: begin
        result_o <= {
          elem_result[6][15:0], elem_result[5][15:0], elem_result[4][15:0], elem_result[3][15:0]
        };
        for (int slot = 0; slot < 4; slot++) begin
          flags_o[slot] <= elem_flags[3+slot];
        end
      end
      Mode32: begin
        result_o   <= {elem_result[2][31:0], elem_result[1][31:0]};
        flags_o[0] <= elem_flags[1];
        flags_o[1] <= elem_flags[2];
      end
      default: begin
        result_o   <= elem_result[0];
        flags_o[0] <= elem_flags[0];
      end
    endcase
  end

  // The top frame bit is the FP64 sign position, which the magnitude clears
  logic unused_top;
  assign unused_top = normalized[FrameW-1];

  `MVU_ASSERT_INIT(SectionsFit, base_of(6) + section_w(6) <= FrameW)

endmodule
