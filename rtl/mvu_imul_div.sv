// Integer divider for one group, one element per lane at a time. The four
// lanes run in lockstep through the elements of their 64-bit word. Operands
// are made positive, the quotient is developed two bits per cycle by two
// restoring radix-2 steps in series, and the signs are put back at the end.
// Operands must stay stable from start_i to done_o.
`include "mvu_assert.svh"

module mvu_imul_div
  import mvu_pkg::*;
(
  input  logic                clk_i,
  // Assertions sample the reset synchronously through disable iff
  // verilator lint_off SYNCASYNCNET
  input  logic                rst_ni,
  // verilator lint_on SYNCASYNCNET
  input  logic                start_i,
  input  vsew_e               width_i,
  input  logic                signed_i,
  input  logic                remainder_i,
  input  logic  [GROUP_W-1:0] dividend_i,
  input  logic  [GROUP_W-1:0] divisor_i,
  output logic                busy_o,
  output logic                done_o,
  output logic                done_next_o,
  output logic  [GROUP_W-1:0] result_o
);

  localparam int unsigned ShiftedW = LANE_W + 1;
  localparam int unsigned DiffW = LANE_W + 2;
  localparam int unsigned ElemIdxW = $clog2(LANE_BYTES);
  localparam int unsigned IterW = $clog2(LANE_W / 2);

  typedef enum logic [2:0] {
    DIV_IDLE,
    DIV_SETUP,
    DIV_ITER,
    DIV_FIX,
    DIV_DONE
  } div_state_e;

  // Extended lane word element
  function automatic logic [LANE_W-1:0] element_of(
      input logic [LANE_W-1:0] word, input vsew_e width, input logic [ElemIdxW-1:0] elem,
      input logic sign);
    unique case (width)
      SEW_8: begin
        logic [7:0] value;
        value = word[8*elem+:8];
        return {{56{sign & value[7]}}, value};
      end
      SEW_16: begin
        logic [15:0] value;
        value = word[16*elem[1:0]+:16];
        return {{48{sign & value[15]}}, value};
      end
      SEW_32: begin
        logic [31:0] value;
        value = word[32*elem[0]+:32];
        return {{32{sign & value[31]}}, value};
      end
      default: return word;
    endcase
  endfunction

  // Control, shared by the lanes
  div_state_e                state_q;
  div_state_e                state_d;
  logic       [ElemIdxW-1:0] elem_q;
  logic       [   IterW-1:0] iter_q;
  logic       [ElemIdxW-1:0] last_elem;
  logic       [   IterW-1:0] last_iter;

  always_comb begin
    unique case (width_i)
      SEW_8: begin
        last_elem = ElemIdxW'(7);
        last_iter = IterW'(3);
      end
      SEW_16: begin
        last_elem = ElemIdxW'(3);
        last_iter = IterW'(7);
      end
      SEW_32: begin
        last_elem = ElemIdxW'(1);
        last_iter = IterW'(15);
      end
      default: begin
        last_elem = ElemIdxW'(0);
        last_iter = IterW'(31);
      end
    endcase
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      DIV_IDLE:  if (start_i) state_d = DIV_SETUP;
      DIV_SETUP: state_d = DIV_ITER;
      DIV_ITER:  if (iter_q == last_iter) state_d = DIV_FIX;
      DIV_FIX:   state_d = (elem_q == last_elem) ? DIV_DONE : DIV_SETUP;
      default:   state_d = DIV_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= DIV_IDLE;
      elem_q  <= '0;
      iter_q  <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == DIV_IDLE) begin
        elem_q <= '0;
      end else if (state_q == DIV_FIX) begin
        elem_q <= elem_q + 1'b1;
      end
      iter_q <= (state_q == DIV_ITER) ? iter_q + 1'b1 : '0;
    end
  end

  assign busy_o = (state_q != DIV_IDLE);
  assign done_o = (state_q == DIV_DONE);
  assign done_next_o = (state_d == DIV_DONE);

  // Lane datapaths
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic [LANE_W-1:0] dividend;
    logic [LANE_W-1:0] divisor;
    logic [LANE_W-1:0] quotient_q;
    logic [LANE_W-1:0] partial_q;
    logic [LANE_W-1:0] divisor_q;
    logic              negate_quotient_q;
    logic              negate_remainder_q;
    logic              by_zero_q;
    logic [LANE_W-1:0] result_q;
    logic [LANE_W-1:0] negate_in;
    logic [LANE_W-1:0] negated;
    logic [LANE_W-1:0] magnitude_divisor;
    logic [LANE_W-1:0] answer;
    logic              dividend_negative;
    logic              divisor_negative;

    assign dividend = element_of(dividend_i[LANE_W*lane+:LANE_W], width_i, elem_q, signed_i);
    assign divisor = element_of(divisor_i[LANE_W*lane+:LANE_W], width_i, elem_q, signed_i);
    assign dividend_negative = signed_i && dividend[LANE_W-1];
    assign divisor_negative = signed_i && divisor[LANE_W-1];

    // One negator serves the dividend at setup and the answer at the end
    always_comb begin
      logic [LANE_W-1:0] quotient;
      logic [LANE_W-1:0] remainder;
      logic negate;

      unique case (width_i)
        SEW_8:   quotient = {56'b0, quotient_q[7:0]};
        SEW_16:  quotient = {48'b0, quotient_q[15:0]};
        SEW_32:  quotient = {32'b0, quotient_q[31:0]};
        default: quotient = quotient_q;
      endcase
      remainder = partial_q;

      if (state_q == DIV_FIX) begin
        negate_in = remainder_i ? remainder : quotient;
        negate = remainder_i ? negate_remainder_q : negate_quotient_q;
      end else begin
        negate_in = dividend;
        negate = dividend_negative;
      end
      negated = negate ? -negate_in : negate_in;
      magnitude_divisor = divisor_negative ? -divisor : divisor;

      if (by_zero_q) begin
        answer = remainder_i ? dividend : '1;
      end else begin
        answer = negated;
      end
    end

    // Two restoring steps per cycle
    logic [ShiftedW-1:0] first_shifted;
    logic [   DiffW-1:0] first_diff;
    logic                first_bit;
    logic [  LANE_W-1:0] first_partial;
    logic [ShiftedW-1:0] second_shifted;
    logic [   DiffW-1:0] second_diff;
    logic                second_bit;
    logic [  LANE_W-1:0] second_partial;

    assign first_shifted = {partial_q, quotient_q[LANE_W-1]};
    assign first_diff = DiffW'(first_shifted) - DiffW'(divisor_q);
    assign first_bit = !first_diff[DiffW-1];
    assign first_partial = first_bit ? first_diff[LANE_W-1:0] : first_shifted[LANE_W-1:0];
    assign second_shifted = {first_partial, quotient_q[LANE_W-2]};
    assign second_diff = DiffW'(second_shifted) - DiffW'(divisor_q);
    assign second_bit = !second_diff[DiffW-1];
    assign second_partial = second_bit ? second_diff[LANE_W-1:0] : second_shifted[LANE_W-1:0];

    always_ff @(posedge clk_i) begin
      unique case (state_q)
        DIV_SETUP: begin
          unique case (width_i)
            SEW_8:   quotient_q <= {negated[7:0], 56'b0};
            SEW_16:  quotient_q <= {negated[15:0], 48'b0};
            SEW_32:  quotient_q <= {negated[31:0], 32'b0};
            default: quotient_q <= negated;
          endcase
          partial_q <= '0;
          divisor_q <= magnitude_divisor;
          negate_quotient_q <= dividend_negative ^ divisor_negative;
          negate_remainder_q <= dividend_negative;
          by_zero_q <= (divisor == '0);
        end
        DIV_ITER: begin
          partial_q  <= second_partial;
          quotient_q <= {quotient_q[LANE_W-3:0], first_bit, second_bit};
        end
        DIV_FIX: begin
          for (int k = 0; k < LANE_BYTES; k++) begin
            logic [ElemIdxW-1:0] owner;
            owner = ElemIdxW'(k >> width_i);
            if (owner == elem_q) begin
              unique case (width_i)
                SEW_8:   result_q[8*k+:8] <= answer[7:0];
                SEW_16:  result_q[8*k+:8] <= answer[8*(k%2)+:8];
                SEW_32:  result_q[8*k+:8] <= answer[8*(k%4)+:8];
                default: result_q[8*k+:8] <= answer[8*k+:8];
              endcase
            end
          end
        end
        default: ;
      endcase
    end

    assign result_o[LANE_W*lane+:LANE_W] = result_q;

    // A partial remainder is below D, so these bits are never set
    logic unused_high;
    assign unused_high = ^{first_diff[DiffW-2:LANE_W], second_diff[DiffW-2:LANE_W]};
  end

  `MVU_ASSERT(StartWhenIdle, start_i |-> state_q == DIV_IDLE, clk_i, rst_ni)
  `MVU_ASSERT(OperandsHeld,
              (start_i || busy_o) && !done_o |=> busy_o && $stable
              ({width_i, signed_i, remainder_i, dividend_i, divisor_i}), clk_i, rst_ni)

endmodule
