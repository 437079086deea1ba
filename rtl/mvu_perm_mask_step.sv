// One step of the mask engine, from a request's operands to what the write
// stage needs. Mask results leave as a payload plus an edge index, from which
// the write stage rebuilds the enables of the mask logic or the data of vmsbf,
// vmsif and vmsof. Only one 256-bit vector is registered this way.
`include "mvu_assert.svh"

module mvu_perm_mask_step
  import mvu_pkg::*;
#(
    parameter int unsigned StepW  = 4,
    parameter int unsigned CountW = VL_W
) (
    input  perm_op_e                   op_i,
    input  vsew_e                      sew_i,
    input  logic                       vm_i,
    // Step body limit
    input  logic     [            8:0] limit_i,
    input  logic     [      StepW-1:0] step_i,
    input  logic     [    GROUP_W-1:0] a_i,
    input  logic     [    GROUP_W-1:0] b_i,
    input  logic     [MASK_STEP_W-1:0] mask_i,
    input  logic     [       XLEN-1:0] scalar_i,
    // Running state, cleared by the caller on the first step
    input  logic     [     CountW-1:0] count_i,
    input  logic                       found_i,
    input  logic     [ ELEM_IDX_W-1:0] first_i,
    output logic     [     CountW-1:0] count_o,
    output logic                       found_o,
    output logic     [ ELEM_IDX_W-1:0] first_o,
    // Set bits of a vcpop step, summed by the caller
    output logic     [            8:0] part_o,
    // Step result
    output logic                       write_o,
    output logic     [    GROUP_W-1:0] payload_o,
    output logic     [            8:0] edge_o,
    output logic     [GROUP_BYTES-1:0] be_o,
    output logic     [ GROUP_W/32-1:0] windows_o,
    output logic                       full_o
);

  localparam int unsigned ElemLogMax = $clog2(MAX_GROUP_ELEMS);
  localparam int unsigned WindowW = 32;
  localparam int unsigned NumWindows = GROUP_W / WindowW;
  localparam int unsigned NumNibbles = MASK_STEP_W / 4;

  function automatic logic [2:0] elem_log(input vsew_e sew);
    return 3'(ElemLogMax) - 3'(sew);
  endfunction

  function automatic logic [8:0] count_ones256(input logic [GROUP_W-1:0] bits);
    logic [8:0] total;
    total = '0;
    for (int part = 0; part < 8; part++) begin
      logic [5:0] part_total;
      part_total = '0;
      for (int index = 0; index < 32; index += 4) begin
        part_total += 6'($countones(bits[32*part+index+:4]));
      end
      total += 9'(part_total);
    end
    return total;
  endfunction

  // Lowest set bit
  function automatic logic [7:0] first_one256(input logic [GROUP_W-1:0] bits);
    logic [15:0] chunk_any;
    logic [ 3:0] chunk;
    logic [15:0] chunk_bits;
    logic [ 3:0] offset;
    for (int index = 0; index < 16; index++) begin
      chunk_any[index] = |bits[16*index+:16];
    end
    chunk = '0;
    for (int index = 15; index >= 0; index--) begin
      if (chunk_any[index]) chunk = 4'(index);
    end
    chunk_bits = bits[16*chunk+:16];
    offset = '0;
    for (int index = 15; index >= 0; index--) begin
      if (chunk_bits[index]) offset = 4'(index);
    end
    return {chunk, offset};
  endfunction

  logic is_logic;
  logic is_count;
  logic is_set;
  logic is_elem;

  assign is_logic = op_i inside {[PERM_MAND : PERM_MXNOR]};
  assign is_count = op_i inside {PERM_CPOP, PERM_FIRST};
  assign is_set   = op_i inside {PERM_MSBF, PERM_MSIF, PERM_MSOF};
  assign is_elem  = op_i inside {PERM_IOTA, PERM_ID};

  // Body of a mask group

  logic [8:0] body_edge;
  logic [GROUP_W-1:0] body;

  assign body_edge = limit_i;

  always_comb begin
    logic [15:0] chunk_below;
    logic [15:0] chunk_at;
    logic [15:0] bit_below;
    for (int index = 0; index < 16; index++) begin
      chunk_below[index] = 5'(index) < body_edge[8:4];
      chunk_at[index] = 5'(index) == body_edge[8:4];
      bit_below[index] = 4'(index) < body_edge[3:0];
    end
    for (int index = 0; index < GROUP_W; index++) begin
      body[index] = chunk_below[index/16] || (chunk_at[index/16] && bit_below[index%16]);
    end
  end

  // Mask logic looks up {vs2, vs1} (b, a) in a four-entry table per bit. The
  // other mask-group ops look up the active bits (v0 in b, or all ones) with
  // vs2 (a) as the source.

  logic [3:0] table_bits;
  logic [GROUP_W-1:0] looked_up;
  logic [GROUP_W-1:0] source;
  logic [GROUP_W-1:0] enables;

  always_comb begin
    unique case (op_i)
      PERM_MAND: table_bits = 4'b1000;
      PERM_MNAND: table_bits = 4'b0111;
      PERM_MANDN: table_bits = 4'b0100;
      PERM_MXOR: table_bits = 4'b0110;
      PERM_MOR: table_bits = 4'b1110;
      PERM_MNOR: table_bits = 4'b0001;
      PERM_MORN: table_bits = 4'b1101;
      PERM_MXNOR: table_bits = 4'b1001;
      default: table_bits = vm_i ? 4'b1111 : 4'b1100;
    endcase
    for (int index = 0; index < GROUP_W; index++) begin
      looked_up[index] = b_i[index] ? (a_i[index] ? table_bits[3] : table_bits[2]) :
          (a_i[index] ? table_bits[1] : table_bits[0]);
    end
  end

  assign enables = looked_up & body;
  assign source  = enables & a_i;

  logic [8:0] source_count;
  logic [7:0] source_first;
  logic       source_any;

  assign source_count = count_ones256(source);
  assign source_first = first_one256(source);
  assign source_any   = (source != '0);
  assign part_o       = source_count;

  // viota and vid steps. vid is viota of all ones.

  logic [ ELEM_IDX_W-1:0] elem_base;
  logic [MASK_STEP_W-1:0] elem_active;
  logic [MASK_STEP_W-1:0] elem_bits;
  logic [     CountW-1:0] elem_value  [MASK_STEP_W];
  logic [     CountW-1:0] elem_total;
  logic [    GROUP_W-1:0] elem_data;
  logic [GROUP_BYTES-1:0] elem_be;

  always_comb begin
    elem_base = ELEM_IDX_W'(step_i) << elem_log(sew_i);
    for (int elem = 0; elem < MASK_STEP_W; elem++) begin
      elem_active[elem] = (9'(elem) < limit_i) && (vm_i || mask_i[elem]);
    end
  end

  // A step's elements start on a multiple of 4 bits of the vs2 group. We shift
  // from the top bit down and keep only the bits still needed.
  always_comb begin
    logic [155:0] by128;
    logic [91:0] by64;
    logic [59:0] by32;
    logic [43:0] by16;
    logic [35:0] by8;
    logic [MASK_STEP_W-1:0] by4;
    by128 = elem_base[7] ? 156'(a_i >> 128) : a_i[155:0];
    by64 = elem_base[6] ? by128[155:64] : by128[91:0];
    by32 = elem_base[5] ? by64[91:32] : by64[59:0];
    by16 = elem_base[4] ? by32[59:16] : by32[43:0];
    by8 = elem_base[3] ? by16[43:8] : by16[35:0];
    by4 = elem_base[2] ? by8[35:4] : by8[31:0];
    elem_bits = (op_i == PERM_ID) ? '1 : by4 & elem_active;
  end

  // Set bits below each element
  always_comb begin
    logic [2:0] nibble_count[NumNibbles];
    logic [5:0] nibble_before[NumNibbles+1];
    logic [3:0] pair[NumNibbles/2];
    logic [CountW-1:0] base;
    for (int nibble = 0; nibble < NumNibbles; nibble++) begin
      nibble_count[nibble] = 3'($countones(elem_bits[4*nibble+:4]));
    end
    for (int index = 0; index < NumNibbles / 2; index++) begin
      pair[index] = 4'(nibble_count[2*index]) + 4'(nibble_count[2*index+1]);
    end
    nibble_before[0] = '0;
    nibble_before[1] = 6'(nibble_count[0]);
    nibble_before[2] = 6'(pair[0]);
    nibble_before[3] = 6'(pair[0]) + 6'(nibble_count[2]);
    nibble_before[4] = 6'(pair[0]) + 6'(pair[1]);
    nibble_before[5] = nibble_before[4] + 6'(nibble_count[4]);
    nibble_before[6] = nibble_before[4] + 6'(pair[2]);
    nibble_before[7] = nibble_before[6] + 6'(nibble_count[6]);
    nibble_before[8] = nibble_before[4] + (6'(pair[2]) + 6'(pair[3]));
    base = (op_i == PERM_ID) ? CountW'(elem_base) : count_i;
    for (int nibble = 0; nibble < NumNibbles; nibble++) begin
      logic [CountW-1:0] nibble_base;
      nibble_base = base + CountW'(nibble_before[nibble]);
      for (int offset = 0; offset < 4; offset++) begin
        logic [1:0] below;
        below = '0;
        for (int lower = 0; lower < offset; lower++) begin
          below += 2'(elem_bits[4*nibble+lower]);
        end
        elem_value[4*nibble+offset] = nibble_base + CountW'(below);
      end
    end
    elem_total = base + CountW'(nibble_before[NumNibbles]);
  end

  always_comb begin
    elem_data = '0;
    for (int elem = 0; elem < MASK_STEP_W; elem++) begin
      unique case (sew_i)
        SEW_8:   elem_data[8*elem+:8] = elem_value[elem][7:0];
        SEW_16:  if (elem < 16) elem_data[16*elem+:16] = 16'(elem_value[elem]);
        SEW_32:  if (elem < 8) elem_data[32*elem+:32] = 32'(elem_value[elem]);
        default: if (elem < 4) elem_data[64*elem+:64] = 64'(elem_value[elem]);
      endcase
    end
    for (int byte_index = 0; byte_index < GROUP_BYTES; byte_index++) begin
      elem_be[byte_index] = elem_active[byte_index>>sew_i];
    end
  end

  // Scalar moves

  logic [XLEN-1:0] element_zero;
  logic [GROUP_BYTES-1:0] scalar_be;

  always_comb begin
    logic boxed;
    boxed = (op_i == PERM_FMV_F_S);
    unique case (sew_i)
      SEW_8: begin
        element_zero = {{56{boxed || a_i[7]}}, a_i[7:0]};
        scalar_be = GROUP_BYTES'(8'h01);
      end
      SEW_16: begin
        element_zero = {{48{boxed || a_i[15]}}, a_i[15:0]};
        scalar_be = GROUP_BYTES'(8'h03);
      end
      SEW_32: begin
        element_zero = {{32{boxed || a_i[31]}}, a_i[31:0]};
        scalar_be = GROUP_BYTES'(8'h0f);
      end
      default: begin
        element_zero = a_i[63:0];
        scalar_be = GROUP_BYTES'(8'hff);
      end
    endcase
  end

  // Step result

  always_comb begin
    logic [ELEM_IDX_W-1:0] first_here;
    logic [5:0] body_bytes;

    first_here = {step_i[0], source_first};
    body_bytes = 6'(body_edge >> 3);

    count_o = count_i;
    found_o = found_i;
    first_o = first_i;
    write_o = 1'b1;
    payload_o = '0;
    edge_o = '0;
    be_o = '0;
    windows_o = '0;

    // A masked mask result goes out as a mask run for every window with an
    // enabled bit, which costs less than finding the windows whose bytes are
    // split.
    if (is_logic || is_set) begin
      for (int byte_index = 0; byte_index < GROUP_BYTES; byte_index++) begin
        be_o[byte_index] = 6'(byte_index) < body_bytes;
      end
      if (body_edge[2:0] != '0) windows_o[body_edge[7:5]] = 1'b1;
    end

    if (is_logic) begin
      payload_o = looked_up;
      edge_o = body_edge;
    end else if (is_set) begin
      payload_o = enables;
      found_o   = found_i || source_any;
      unique case (op_i)
        PERM_MSBF: edge_o = found_i ? 9'd0 : source_any ? 9'(source_first) : 9'(GROUP_W);
        PERM_MSIF: edge_o = found_i ? 9'd0 : source_any ? 9'(source_first) + 9'd1 : 9'(GROUP_W);
        default:   edge_o = (found_i || !source_any) ? 9'(GROUP_W) : 9'(source_first);
      endcase
      if (!vm_i) begin
        be_o = '0;
        for (int window = 0; window < NumWindows; window++) begin
          windows_o[window] = |enables[WindowW*window+:WindowW];
        end
      end
    end else if (is_count) begin
      write_o = 1'b0;
      found_o = found_i || source_any;
      if (!found_i) first_o = first_here;
      if (op_i == PERM_FIRST) payload_o = found_o ? GROUP_W'(first_o) : GROUP_W'({XLEN{1'b1}});
    end else if (is_elem) begin
      payload_o = elem_data;
      be_o = elem_be;
      count_o = elem_total;
    end else if (op_i inside {PERM_MV_X_S, PERM_FMV_F_S}) begin
      write_o   = 1'b0;
      payload_o = GROUP_W'(element_zero);
    end else begin
      payload_o = GROUP_W'(scalar_i);
      be_o = scalar_be;
    end

    full_o = (be_o != '0) || (windows_o == '0);
  end

endmodule
