// Divide and square root iterator of one lane, taking the lane's elements
// one after another. We normalize dividend and divisor through one shared
// normalizer, run a radix-2 SRT recurrence with a carry-save remainder at two
// digits per cycle, then resolve the remainder sign and zero test with one
// adder. Results leave as rounding input or as a finished special value, cut
// to each slice's width.
`include "mvu_assert.svh"

module mvu_fdiv_iter
  import mvu_pkg::*;
  import mvu_fdiv_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  input  logic         start_i,
  input  cfg_t         cfg_i,
  input  logic  [63:0] a_i,
  input  logic  [63:0] b_i,
  output logic         done_o,
  output elem_t        result_o[4]
);

  localparam int unsigned NumSlices = 4;
  localparam int unsigned Frac = 60;
  localparam int unsigned CountW = 5;

  typedef enum logic [2:0] {
    IDLE,
    LOAD_X,
    LOAD_D,
    ITERATE,
    RESOLVE,
    CORRECT
  } state_e;

  typedef struct packed {
    logic [63:0] rem_sum;
    logic [63:0] rem_carry;
    logic [63:0] root;
    logic [63:0] root_minus;
    logic [63:0] position;
  } srt_t;

  // One radix-2 digit. The estimate is the top five bits (four integer, one
  // fraction) of the doubled carry-save remainder.
  function automatic srt_t srt_step(input srt_t state, input logic sqrt,
                                    input logic [63:0] divisor);
    srt_t next;
    logic [63:0] sum2;
    logic [63:0] carry2;
    logic [63:0] term;
    logic [4:0] estimate;
    logic plus;
    logic minus;
    logic carry_in;

    sum2 = state.rem_sum << 1;
    carry2 = state.rem_carry << 1;
    estimate = sum2[63:59] + carry2[63:59];
    plus = !estimate[4];
    minus = estimate[4] && (estimate != 5'b11111);

    term = '0;
    carry_in = 1'b0;
    if (plus) begin
      term = sqrt ? ~((state.root << 1) | state.position) : ~divisor;
      carry_in = 1'b1;
    end else if (minus) begin
      term = sqrt ? ((state.root_minus << 1) | (state.position << 1) | state.position) : divisor;
    end

    next.rem_sum = sum2 ^ carry2 ^ term;
    next.rem_carry = {
      ((sum2[62:0] & carry2[62:0]) | (sum2[62:0] & term[62:0]) | (carry2[62:0] & term[62:0])),
      carry_in
    };

    if (plus) begin
      next.root = state.root | state.position;
      next.root_minus = state.root;
    end else if (minus) begin
      next.root = state.root_minus | state.position;
      next.root_minus = state.root_minus;
    end else begin
      next.root = state.root;
      next.root_minus = state.root_minus | state.position;
    end
    next.position = state.position >> 1;
    return next;
  endfunction

  // Element selection and normalization

  state_e state_q;
  srt_t srt_q;
  srt_t srt_d;
  logic [63:0] divisor_q;
  logic [1:0] elem_q;
  logic [CountW-1:0] count_q;
  logic done_q;
  logic sqrt;
  logic last_elem;

  logic x_sign_q;
  logic [EXP_W-1:0] x_exp_q;
  fp_fields_t x_fields_q;
  logic [EXP_W-1:0] res_exp_q;

  fp_fields_t load_fields;
  logic [63:0] load_raw;
  logic [63:0] load_sig;
  logic [6:0] load_zeros;
  logic load_empty;
  logic [63:0] norm_sig;
  logic [EXP_W-1:0] norm_exp;

  assign sqrt = (cfg_i.op == FDIV_SQRT);
  assign last_elem = (3'(elem_q) == 3'((64 >> (cfg_i.width + 3)) - 1));

  always_comb begin
    logic [63:0] source;
    logic dividend_is_a;
    dividend_is_a = (cfg_i.op == FDIV_RDIV);
    if (state_q == LOAD_X) begin
      source = dividend_is_a ? a_i : b_i;
    end else begin
      source = dividend_is_a ? b_i : a_i;
    end
    unique case (cfg_i.width)
      SEW_16:  load_raw = {48'b0, source[16*elem_q+:16]};
      SEW_32:  load_raw = {32'b0, source[32*elem_q[0]+:32]};
      default: load_raw = source;
    endcase
    load_fields = fp_fields(load_raw, cfg_i.width);
    load_sig = fp_significand(load_fields, cfg_i.width);
  end

  mvu_lzc #(
      .WIDTH(64)
  ) u_lzc (
      .data_i (load_sig),
      .count_o(load_zeros),
      .empty_o(load_empty)
  );

  assign norm_sig = load_sig << load_zeros;
  assign norm_exp = fp_exponent(load_fields, cfg_i.width) - EXP_W'(load_zeros);

  // Special operands
  logic special;
  logic [63:0] special_value;
  logic [4:0] special_flags;

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    fp_fields_t x;
    fp_fields_t d;
    // verilator lint_on UNUSEDSIGNAL
    logic sign;
    x = sqrt ? load_fields : x_fields_q;
    d = load_fields;
    sign = x.sign ^ d.sign;
    special = 1'b1;
    special_flags = 5'd0;
    special_value = canonical_nan(cfg_i.width);
    if (sqrt) begin
      if (x.nan) begin
        special_flags = x.snan ? FLAG_NV : 5'd0;
      end else if (x.zero) begin
        special_value = zero_of(x.sign, cfg_i.width);
      end else if (x.sign) begin
        special_flags = FLAG_NV;
      end else if (x.infinite) begin
        special_value = infinity(1'b0, cfg_i.width);
      end else begin
        special = 1'b0;
      end
    end else begin
      if (x.nan || d.nan) begin
        special_flags = (x.snan || d.snan) ? FLAG_NV : 5'd0;
      end else if ((x.infinite && d.infinite) || (x.zero && d.zero)) begin
        special_flags = FLAG_NV;
      end else if (x.infinite) begin
        special_value = infinity(sign, cfg_i.width);
      end else if (d.zero) begin
        special_flags = FLAG_DZ;
        special_value = infinity(sign, cfg_i.width);
      end else if (x.zero || d.infinite) begin
        special_value = zero_of(sign, cfg_i.width);
      end else begin
        special = 1'b0;
      end
    end
  end

  // Final remainder, one adder
  logic [63:0] adder_b;
  logic [63:0] adder_sum;
  logic [63:0] final_root;
  logic final_sticky;
  logic [63:0] final_sig;
  logic [EXP_W-1:0] final_exp;
  logic negative;

  assign negative = srt_q.rem_sum[63];
  always_comb begin
    if (state_q == RESOLVE) begin
      adder_b = srt_q.rem_carry;
    end else if (sqrt) begin
      adder_b = (srt_q.root_minus | srt_q.position) << 1;
    end else begin
      adder_b = divisor_q;
    end
  end
  assign adder_sum = srt_q.rem_sum + adder_b;
  assign final_root = negative ? srt_q.root_minus : srt_q.root;
  assign final_sticky = negative ? (adder_sum != '0) : (srt_q.rem_sum != '0);
  assign final_sig = final_root[Frac-1] ? (final_root << 4) : (final_root << 5);
  assign final_exp = final_root[Frac-1] ? res_exp_q : res_exp_q - EXP_W'(1);

  // Iterations at two digits a cycle (14, 26 or 56 digits)
  logic [CountW-1:0] iterations;
  always_comb begin
    unique case (cfg_i.width)
      SEW_16:  iterations = CountW'(7);
      SEW_32:  iterations = CountW'(13);
      default: iterations = CountW'(28);
    endcase
  end

  // Recurrence start values
  srt_t start_div;
  srt_t start_sqrt;
  always_comb begin
    logic [63:0] root_frame;
    start_div = '0;
    start_div.rem_sum = srt_q.rem_sum >> 5;
    start_div.position = 64'd1 << (Frac - 1);

    root_frame = norm_exp[0] ? (norm_sig >> 4) : (norm_sig >> 5);
    start_sqrt = '0;
    start_sqrt.rem_sum = root_frame | (64'hf << Frac);
    start_sqrt.root = 64'd1 << Frac;
    start_sqrt.position = 64'd1 << (Frac - 1);
  end

  // Sequencing

  logic  write_result;
  elem_t next_result;

  always_comb begin
    srt_t one;
    one = srt_step(srt_q, sqrt, divisor_q);
    srt_d = srt_q;
    write_result = 1'b0;
    next_result = '0;
    unique case (state_q)
      LOAD_X: begin
        if (sqrt) begin
          srt_d = start_sqrt;
          write_result = special;
        end else begin
          srt_d.rem_sum = norm_sig;
        end
      end
      LOAD_D: begin
        srt_d = start_div;
        write_result = special;
      end
      ITERATE: begin
        srt_d = srt_step(one, sqrt, divisor_q);
      end
      RESOLVE: begin
        srt_d.rem_sum   = adder_sum;
        srt_d.rem_carry = '0;
      end
      CORRECT: begin
        write_result = 1'b1;
      end
      default: ;
    endcase

    if (state_q == CORRECT) begin
      next_result.kind = ELEM_ROUND;
      next_result.sign = sqrt ? 1'b0 : x_sign_q;
      next_result.exp = final_exp;
      next_result.value = final_sig;
      next_result.sticky = final_sticky;
    end else begin
      next_result.kind  = ELEM_DONE;
      next_result.value = special_value;
      next_result.flags = special_flags;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IDLE;
      done_q  <= 1'b0;
      elem_q  <= '0;
      count_q <= '0;
    end else begin
      unique case (state_q)
        IDLE: begin
          if (start_i) begin
            state_q <= LOAD_X;
            done_q  <= 1'b0;
            elem_q  <= '0;
          end
        end
        LOAD_X: begin
          state_q <= sqrt ? (special ? (last_elem ? IDLE : LOAD_X) : ITERATE) : LOAD_D;
        end
        LOAD_D: begin
          state_q <= special ? (last_elem ? IDLE : LOAD_X) : ITERATE;
        end
        ITERATE: begin
          if (count_q == CountW'(1)) begin
            state_q <= RESOLVE;
          end
        end
        RESOLVE: state_q <= CORRECT;
        CORRECT: state_q <= last_elem ? IDLE : LOAD_X;
        default: state_q <= IDLE;
      endcase

      if (state_q == ITERATE) begin
        count_q <= count_q - CountW'(1);
      end else begin
        count_q <= iterations;
      end

      if (write_result) begin
        elem_q <= elem_q + 2'd1;
        if (last_elem) begin
          done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    srt_q <= srt_d;
    if (state_q == LOAD_X) begin
      x_fields_q <= load_fields;
      x_sign_q <= load_fields.sign;
      x_exp_q <= norm_exp;
      res_exp_q <= $signed(norm_exp) >>> 1;
    end
    if (state_q == LOAD_D) begin
      divisor_q <= norm_sig >> 4;
      x_sign_q  <= x_sign_q ^ load_fields.sign;
      res_exp_q <= x_exp_q - norm_exp;
    end
  end

  // Results cut per slice
  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_result
    localparam int unsigned SliceW = (slice == 0) ? 64 : ((slice == 1) ? 32 : 16);
    elem_kind_e kind_q;
    logic sign_q;
    logic [EXP_W-1:0] exp_q;
    logic [SliceW-1:0] value_q;
    logic sticky_q;
    logic [4:0] flags_q;
    logic cut_sticky;

    if (SliceW < 64) begin : g_cut
      assign cut_sticky = (next_result.value[63-SliceW:0] != '0);
    end else begin : g_whole
      assign cut_sticky = 1'b0;
    end

    always_ff @(posedge clk_i) begin
      if (write_result && elem_q == 2'(slice)) begin
        kind_q  <= next_result.kind;
        sign_q  <= next_result.sign;
        exp_q   <= next_result.exp;
        flags_q <= next_result.flags;
        if (next_result.kind == ELEM_ROUND) begin
          value_q  <= next_result.value[63-:SliceW];
          sticky_q <= next_result.sticky || cut_sticky;
        end else begin
          value_q  <= next_result.value[SliceW-1:0];
          sticky_q <= 1'b0;
        end
      end
    end

    always_comb begin
      result_o[slice] = '0;
      result_o[slice].kind = kind_q;
      result_o[slice].sign = sign_q;
      result_o[slice].exp = exp_q;
      result_o[slice].value = 64'(value_q);
      result_o[slice].sticky = sticky_q;
      result_o[slice].flags = flags_q;
    end
  end

  assign done_o = done_q && (state_q == IDLE);

  // A zero significand is a special operand and never reaches the recurrence
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, load_empty};

  `MVU_ASSERT(StartWhenIdle, start_i |-> state_q == IDLE, clk_i, rst_ni)
  `MVU_ASSERT(DivisorNormalized, state_q == ITERATE && !sqrt |-> divisor_q[Frac-1], clk_i, rst_ni)

endmodule
