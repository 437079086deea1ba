// Cover points of tb_top, from its own port traffic, bound into tb_top

module tb_top_cover
  import mvu_pkg::*;
  import mvu_ref_pkg::*;
  import mvu_tb_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input logic       issue_valid_i,
  input logic       issue_ready_i,
  input issue_req_t issue_i,
  input logic       kill_i,
  input logic       kill_done_i,
  input logic       resp_valid_i,
  input logic       resp_ready_i,
  input resp_t      resp_i,
  input logic       tlb_req_valid_i,
  input logic       tlb_req_ready_i,
  input logic       tlb_rsp_valid_i,
  input tlb_rsp_t   tlb_rsp_i,
  input logic       ar_valid_i,
  input logic       ar_ready_i,
  input axi_ar_t    ar_i,
  input logic       r_valid_i,
  input logic       r_ready_i,
  input axi_r_t     r_i,
  input logic       aw_valid_i,
  input logic       aw_ready_i,
  input axi_aw_t    aw_i,
  input logic       b_valid_i,
  input logic       b_ready_i,
  input axi_b_t     b_i,
  input logic       bus_err_irq_i,
  input logic       bus_err_clear_i
);

  localparam bit [5:0] FUNCT6_VFREDOSUM = 6'b000011;
  localparam bit [5:0] FUNCT6_VFWREDOSUM = 6'b110011;
  localparam bit [5:0] FUNCT6_VFWMACC = 6'b111100;
  localparam bit [5:0] FUNCT6_VFWNMSAC = 6'b111111;

  // Enum values as plain constants, which bins need
  localparam int CAUSE_ILLEGAL_INSN_VALUE = int'(CAUSE_ILLEGAL_INSN);
  localparam int CAUSE_LD_MISALIGN_VALUE = int'(CAUSE_LD_MISALIGN);
  localparam int CAUSE_LD_ACCESS_VALUE = int'(CAUSE_LD_ACCESS);
  localparam int CAUSE_ST_MISALIGN_VALUE = int'(CAUSE_ST_MISALIGN);
  localparam int CAUSE_ST_ACCESS_VALUE = int'(CAUSE_ST_ACCESS);
  localparam int CAUSE_LD_PAGE_VALUE = int'(CAUSE_LD_PAGE);
  localparam int CAUSE_ST_PAGE_VALUE = int'(CAUSE_ST_PAGE);
  localparam int UNIT_IALU_VALUE = int'(UNIT_IALU);
  localparam int UNIT_IMUL_VALUE = int'(UNIT_IMUL);
  localparam int UNIT_PERM_VALUE = int'(UNIT_PERM);
  localparam int UNIT_LSU_VALUE = int'(UNIT_LSU);
  localparam int UNIT_FMA_VALUE = int'(UNIT_FMA);
  localparam int UNIT_FDIV_VALUE = int'(UNIT_FDIV);

  localparam int FRED_NAN_PAYLOAD = 0;
  localparam int FRED_SIGNED_ZEROS = 1;
  localparam int FRED_NO_ACTIVE = 2;

  localparam int KIND_CLASS_LOAD = 0;
  localparam int KIND_CLASS_STORE = 1;
  localparam int KIND_CLASS_COMPUTE = 2;
  localparam int KIND_CLASS_CONFIG = 3;

  // Accepted instructions still owed a response, in order
  issue_req_t pending[$];

  // Every flop here starts with a random value, so the state and the events
  // are given initial values for the time before the first reset
  int axi_reads = 0;
  int axi_writes = 0;
  int tlb_requests = 0;
  bit response_held = 1'b0;
  bit reset_seen = 1'b1;
  int edges_since_release = 0;
  bit kill_window = 1'b0;
  bit trap_taken = 1'b0;
  int kill_classes[$];
  int kill_answered = 0;

  // One-cycle events for the cover properties
  logic seg8_resume_mid_register = 1'b0;
  logic ff_fault_element0 = 1'b0;
  logic ff_trim_element5 = 1'b0;
  logic ff_trim_at_vstart = 1'b0;
  logic masked_mu_vl0_arith = 1'b0;
  logic masked_mu_vl0_mem = 1'b0;
  logic masked_mu_vstart_eq_vl_mem = 1'b0;
  logic masked_mu_vstart_gt_vl_mem = 1'b0;
  logic kill_issue_queue_full = 1'b0;
  logic kill_issue_queue_empty = 1'b0;
  logic kill_after_trap = 1'b0;
  logic kill_with_trap_response = 1'b0;
  logic kill_tlb_request_presented = 1'b0;
  logic kill_tlb_responses_owed = 1'b0;
  logic kill_axi_reads_outstanding = 1'b0;
  logic kill_axi_writes_outstanding = 1'b0;
  logic kill_response_held = 1'b0;
  logic kill_issue_discarded = 1'b0;
  logic kill_response_transferred = 1'b0;
  logic trap_response_in_kill = 1'b0;
  logic reset_insns_in_flight = 1'b0;
  logic reset_axi_reads_outstanding = 1'b0;
  logic reset_axi_writes_outstanding = 1'b0;
  logic reset_tlb_requests_outstanding = 1'b0;
  logic reset_response_held = 1'b0;
  logic issue_first_cycle_after_reset = 1'b0;
  logic issue_queue_full = 1'b0;
  logic axi_reads_all_ids = 1'b0;
  logic axi_writes_all = 1'b0;
  logic tlb_requests_all = 1'b0;
  logic read_burst_ends_at_4k = 1'b0;
  logic write_burst_ends_at_4k = 1'b0;
  logic huge_page_translation = 1'b0;
  logic read_error = 1'b0;
  logic write_error = 1'b0;
  logic error_while_irq_high = 1'b0;
  logic clear_with_new_error = 1'b0;

  // Trap causes
  covergroup cg_trap_cause with function sample (int cause);
    cp_cause: coverpoint cause {
      bins illegal_insn = {CAUSE_ILLEGAL_INSN_VALUE};
      bins load_misaligned = {CAUSE_LD_MISALIGN_VALUE};
      bins load_access_fault = {CAUSE_LD_ACCESS_VALUE};
      bins store_misaligned = {CAUSE_ST_MISALIGN_VALUE};
      bins store_access_fault = {CAUSE_ST_ACCESS_VALUE};
      bins load_page_fault = {CAUSE_LD_PAGE_VALUE};
      bins store_page_fault = {CAUSE_ST_PAGE_VALUE};
    }
  endgroup

  // SEW and LMUL of every retired instruction, by unit. The setting is
  // vsew x 8 + vlmul, and only the legal vtype values have bins.
  covergroup cg_int_unit_config with function sample (int unit, int setting);
    cp_unit: coverpoint unit {
      bins ialu = {UNIT_IALU_VALUE};
      bins imul = {UNIT_IMUL_VALUE};
      bins perm = {UNIT_PERM_VALUE};
      bins lsu = {UNIT_LSU_VALUE};
    }
    cp_config: coverpoint setting {
      bins e8_mf8 = {5};
      bins e8_mf4 = {6};
      bins e8_mf2 = {7};
      bins e8_m1 = {0};
      bins e8_m2 = {1};
      bins e8_m4 = {2};
      bins e8_m8 = {3};
      bins e16_mf4 = {14};
      bins e16_mf2 = {15};
      bins e16_m1 = {8};
      bins e16_m2 = {9};
      bins e16_m4 = {10};
      bins e16_m8 = {11};
      bins e32_mf2 = {23};
      bins e32_m1 = {16};
      bins e32_m2 = {17};
      bins e32_m4 = {18};
      bins e32_m8 = {19};
      bins e64_m1 = {24};
      bins e64_m2 = {25};
      bins e64_m4 = {26};
      bins e64_m8 = {27};
    }
    unit_config: cross cp_unit, cp_config;
  endgroup

  // FP units have no SEW 8 here; the FP divide unit's SEW 8 conversions
  // are counted on their own below
  covergroup cg_fp_unit_config with function sample (int unit, int setting);
    cp_unit: coverpoint unit {
      bins fma = {UNIT_FMA_VALUE};
      bins fdiv = {UNIT_FDIV_VALUE};
    }
    cp_config: coverpoint setting {
      bins e16_mf4 = {14};
      bins e16_mf2 = {15};
      bins e16_m1 = {8};
      bins e16_m2 = {9};
      bins e16_m4 = {10};
      bins e16_m8 = {11};
      bins e32_mf2 = {23};
      bins e32_m1 = {16};
      bins e32_m2 = {17};
      bins e32_m4 = {18};
      bins e32_m8 = {19};
      bins e64_m1 = {24};
      bins e64_m2 = {25};
      bins e64_m4 = {26};
      bins e64_m8 = {27};
    }
    unit_config: cross cp_unit, cp_config;
  endgroup

  // Only the Zvfh conversions between FP16 and 8-bit integers run at SEW 8,
  // and they widen or narrow, so LMUL 8 cannot occur
  covergroup cg_fdiv_sew8_config with function sample (int setting);
    cp_config: coverpoint setting {
      bins e8_mf8 = {5};
      bins e8_mf4 = {6};
      bins e8_mf2 = {7};
      bins e8_m1 = {0};
      bins e8_m2 = {1};
      bins e8_m4 = {2};
    }
  endgroup

  // Ordered FP sums over NaN payloads, over signed zeros and with no active
  // element, at every source SEW
  covergroup cg_fredosum with function sample (int sew, int operands);
    cp_sew: coverpoint sew {
      bins fp16 = {16};
      bins fp32 = {32};
      bins fp64 = {64};
    }
    cp_operands: coverpoint operands {
      bins nan_payload = {FRED_NAN_PAYLOAD};
      bins signed_zeros = {FRED_SIGNED_ZEROS};
      bins no_active = {FRED_NO_ACTIVE};
    }
    sew_operands: cross cp_sew, cp_operands;
  endgroup

  // Widening FP16 multiply-adds with a subnormal input, per rounding mode
  covergroup cg_wfma16_subnormal with function sample (int frm);
    cp_frm: coverpoint frm {
      bins rne = {0};
      bins rtz = {1};
      bins rdn = {2};
      bins rup = {3};
      bins rmm = {4};
    }
  endgroup

  // What became of each accepted instruction unanswered at kill_i
  covergroup cg_kill_outcome with function sample (int kind_class, bit responded, bit oldest);
    cp_class: coverpoint kind_class {
      bins load = {KIND_CLASS_LOAD};
      bins store = {KIND_CLASS_STORE};
      bins compute = {KIND_CLASS_COMPUTE};
      bins configuration = {KIND_CLASS_CONFIG};
    }
    cp_responded: coverpoint responded {
      bins flushed = {0};
      bins responded = {1};
    }
    cp_oldest: coverpoint oldest {
      bins younger = {0};
      bins oldest = {1};
    }
    class_outcome: cross cp_class, cp_responded, cp_oldest;
  endgroup

  cg_trap_cause       trap_cause = new;
  cg_int_unit_config  int_unit_config = new;
  cg_fp_unit_config   fp_unit_config = new;
  cg_fdiv_sew8_config fdiv_sew8_config = new;
  cg_fredosum         fredosum = new;
  cg_wfma16_subnormal wfma16_subnormal = new;
  cg_kill_outcome     kill_outcome = new;

  // ------------------------------------------------------------------
  // Operand classes, at SEW in the low bits

  function automatic bit is_nan(bit [63:0] value, int sew);
    int mantissa = sew == 16 ? 10 : (sew == 32 ? 23 : 52);
    bit [63:0] exponent = (value >> mantissa) & ((64'd1 << (sew - 1 - mantissa)) - 1);
    bit [63:0] fraction = value & ((64'd1 << mantissa) - 1);
    return exponent == (64'd1 << (sew - 1 - mantissa)) - 1 && fraction != 0;
  endfunction

  function automatic bit is_canonical_nan(bit [63:0] value, int sew);
    case (sew)
      16: return value[15:0] == 16'h7e00;
      32: return value[31:0] == 32'h7fc0_0000;
      default: return value == 64'h7ff8_0000_0000_0000;
    endcase
  endfunction

  function automatic bit is_subnormal(bit [63:0] value, int sew);
    int mantissa = sew == 16 ? 10 : (sew == 32 ? 23 : 52);
    bit [63:0] magnitude = value & ((64'd1 << (sew - 1)) - 1);
    return magnitude != 0 && magnitude < (64'd1 << mantissa);
  endfunction

  function automatic bit is_zero(bit [63:0] value, int sew);
    return (value & ((64'd1 << (sew - 1)) - 1)) == 0;
  endfunction

  function automatic bit [63:0] element(int base, int index, int sew);
    bit [63:0] value = env.model.read_elem(base, index, sew);
    return sew == 64 ? value : value & ((64'd1 << sew) - 1);
  endfunction

  // ------------------------------------------------------------------
  // Classification of one response. It runs before the core model steps
  // the reference model for this response, so the model holds the CSRs and
  // registers the instruction executed with.

  function automatic void cover_fredosum(ref_insn_t d);
    int sew = env.model.cur_sew();
    int start_sew = d.funct6 == FUNCT6_VFWREDOSUM ? 2 * sew : sew;
    bit [63:0] start = element(d.vs1, 0, start_sew);
    bit nan_payload = is_nan(start, start_sew) && !is_canonical_nan(start, start_sew);
    bit zeros_only = is_zero(start, start_sew);
    bit negative_zero = zeros_only && start[start_sew-1];
    int active = 0;
    if (env.model.vl == 0) return;
    for (int i = int'(env.model.vstart); i < int'(env.model.vl); i++) begin
      bit [63:0] value;
      if (!d.vm && !env.model.mask_bit(0, i)) continue;
      active++;
      value = element(d.vs2, i, sew);
      if (is_nan(value, sew) && !is_canonical_nan(value, sew)) nan_payload = 1'b1;
      if (!is_zero(value, sew)) zeros_only = 1'b0;
      else if (value[sew-1]) negative_zero = 1'b1;
    end
    if (nan_payload) fredosum.sample(sew, FRED_NAN_PAYLOAD);
    if (zeros_only && negative_zero && active > 0) fredosum.sample(sew, FRED_SIGNED_ZEROS);
    if (active == 0) fredosum.sample(sew, FRED_NO_ACTIVE);
  endfunction

  function automatic void cover_wfma16(ref_insn_t d, issue_req_t request);
    bit subnormal = 1'b0;
    if (d.funct3 == OPFVF) begin
      bit [63:0] scalar = request.rs1[63:16] == '1 ? 64'(request.rs1[15:0]) : 64'h7e00;
      subnormal = is_subnormal(scalar, 16);
    end
    for (int i = int'(env.model.vstart); i < int'(env.model.vl) && !subnormal; i++) begin
      if (!d.vm && !env.model.mask_bit(0, i)) continue;
      if (is_subnormal(element(d.vs2, i, 16), 16)) subnormal = 1'b1;
      if (d.funct3 == OPFVV && is_subnormal(element(d.vs1, i, 16), 16)) subnormal = 1'b1;
    end
    if (subnormal) wfma16_subnormal.sample(int'(request.frm));
  endfunction

  function automatic void cover_response(issue_req_t request, resp_t response);
    ref_insn_t d = env.model.decode(request.insn);
    bit memory = d.kind inside {KIND_LOAD, KIND_STORE};
    bit retired = !response.trap;
    bit masked_mu = !d.vm && !env.model.vill() && !env.model.vtype[7];
    int vl = int'(env.model.vl);
    int vstart = int'(env.model.vstart);
    int setting = 8 * int'(env.model.vtype[5:3]) + int'(env.model.vtype[2:0]);

    if (response.trap) trap_cause.sample(int'(response.cause));

    if (retired && !env.model.vill() && (d.kind == KIND_ARITH || memory)) begin
      if (d.unit inside {UNIT_FMA, UNIT_FDIV} && env.model.cur_sew() > 8)
        fp_unit_config.sample(int'(d.unit), setting);
      else if (d.unit == UNIT_FDIV) fdiv_sew8_config.sample(setting);
      else int_unit_config.sample(int'(d.unit), setting);
    end

    // Segment loads of eight fields resumed inside a register
    if (retired && d.kind == KIND_LOAD && d.nf == 3'd7 && d.umop != UMOP_WHOLE && vstart > 0 &&
        vstart < vl) begin
      int data_eew = d.mop inside {MOP_INDEX_U, MOP_INDEX_O} ? env.model.cur_sew() : d.eew;
      if (vstart * data_eew / 8 % VLENB != 0) seg8_resume_mid_register <= 1'b1;
    end

    // Fault-only-first loads
    if (d.kind == KIND_LOAD && d.mop == MOP_UNIT && d.umop == UMOP_FF) begin
      if (response.trap) ff_fault_element0 <= 1'b1;
      else if (vstart == 0 && int'(response.vl) == 5 && vl > 5) ff_trim_element5 <= 1'b1;
      else if (vstart > 0 && int'(response.vl) == vstart && vl > vstart)
        ff_trim_at_vstart <= 1'b1;
    end

    // Nothing to do under mask-undisturbed
    if (retired && masked_mu) begin
      if (d.kind == KIND_ARITH && vl == 0) masked_mu_vl0_arith <= 1'b1;
      if (memory && vl == 0) masked_mu_vl0_mem <= 1'b1;
      if (memory && vl > 0 && vstart == vl) masked_mu_vstart_eq_vl_mem <= 1'b1;
      if (memory && vstart > vl) masked_mu_vstart_gt_vl_mem <= 1'b1;
    end

    if (retired && d.kind == KIND_ARITH && d.funct3 == OPFVV &&
        d.funct6 inside {FUNCT6_VFREDOSUM, FUNCT6_VFWREDOSUM})
      cover_fredosum(d);

    if (retired && d.kind == KIND_ARITH && d.funct3 inside {OPFVV, OPFVF} &&
        d.funct6 inside {[FUNCT6_VFWMACC : FUNCT6_VFWNMSAC]} && env.model.cur_sew() == 16)
      cover_wfma16(d, request);
  endfunction

  function automatic int kind_class(issue_req_t request);
    ref_insn_t d = env.model.decode(request.insn);
    case (d.kind)
      KIND_LOAD: return KIND_CLASS_LOAD;
      KIND_STORE: return KIND_CLASS_STORE;
      KIND_ARITH: return KIND_CLASS_COMPUTE;
      default: return KIND_CLASS_CONFIG;
    endcase
  endfunction

  function automatic bit ends_at_4k(logic [PADDR_W-1:0] address, logic [7:0] length);
    longint last_byte = longint'({address[PADDR_W-1:5], 5'd0}) + 32 * (longint'(length) + 1) - 1;
    return last_byte % 4096 == 4095;
  endfunction

  // ------------------------------------------------------------------
  // Port watch, at the falling edge where the handshakes of the coming
  // rising edge have settled

  // Rising edges since the release, so that the first cycle after reset is
  // known at its falling edge whichever way the release races it
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) edges_since_release <= 0;
    else if (edges_since_release < 2) edges_since_release <= edges_since_release + 1;
  end

  // The instruction presented in the first cycle is sampled at the edge that
  // ends that cycle
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) issue_first_cycle_after_reset <= 1'b0;
    else issue_first_cycle_after_reset <= edges_since_release == 0 && issue_valid_i;
  end

  always @(negedge clk_i) begin
    bit issue_taken;
    bit response_taken;
    bit trap_response;
    bit read_error_now;
    bit write_error_now;
    issue_req_t request;

    seg8_resume_mid_register <= 1'b0;
    ff_fault_element0 <= 1'b0;
    ff_trim_element5 <= 1'b0;
    ff_trim_at_vstart <= 1'b0;
    masked_mu_vl0_arith <= 1'b0;
    masked_mu_vl0_mem <= 1'b0;
    masked_mu_vstart_eq_vl_mem <= 1'b0;
    masked_mu_vstart_gt_vl_mem <= 1'b0;
    kill_issue_queue_full <= 1'b0;
    kill_issue_queue_empty <= 1'b0;
    kill_after_trap <= 1'b0;
    kill_with_trap_response <= 1'b0;
    kill_tlb_request_presented <= 1'b0;
    kill_tlb_responses_owed <= 1'b0;
    kill_axi_reads_outstanding <= 1'b0;
    kill_axi_writes_outstanding <= 1'b0;
    kill_response_held <= 1'b0;
    kill_issue_discarded <= 1'b0;
    kill_response_transferred <= 1'b0;
    trap_response_in_kill <= 1'b0;
    reset_insns_in_flight <= 1'b0;
    reset_axi_reads_outstanding <= 1'b0;
    reset_axi_writes_outstanding <= 1'b0;
    reset_tlb_requests_outstanding <= 1'b0;
    reset_response_held <= 1'b0;
    issue_queue_full <= 1'b0;
    axi_reads_all_ids <= 1'b0;
    axi_writes_all <= 1'b0;
    tlb_requests_all <= 1'b0;
    read_burst_ends_at_4k <= 1'b0;
    write_burst_ends_at_4k <= 1'b0;
    huge_page_translation <= 1'b0;
    read_error <= 1'b0;
    write_error <= 1'b0;
    error_while_irq_high <= 1'b0;
    clear_with_new_error <= 1'b0;

    if (env == null) begin
    end else if (!rst_ni) begin
      if (!reset_seen) begin
        reset_insns_in_flight <= pending.size() > 0;
        reset_axi_reads_outstanding <= axi_reads > 0;
        reset_axi_writes_outstanding <= axi_writes > 0;
        reset_tlb_requests_outstanding <= tlb_requests > 0;
        reset_response_held <= response_held;
      end
      reset_seen = 1'b1;
      pending.delete();
      kill_classes.delete();
      axi_reads = 0;
      axi_writes = 0;
      tlb_requests = 0;
      response_held = 1'b0;
      kill_window = 1'b0;
      trap_taken = 1'b0;
    end else begin
      reset_seen = 1'b0;
      issue_taken = issue_valid_i && issue_ready_i;
      response_taken = resp_valid_i && resp_ready_i;
      trap_response = response_taken && resp_i.trap;

      // Responses first, because one in the cycle of kill_i or kill_done_o
      // stands
      if (response_taken && pending.size() > 0) begin
        request = pending.pop_front();
        if (request.tag == resp_i.tag) cover_response(request, resp_i);
        if (kill_window || kill_i) kill_answered++;
      end
      if (trap_response) trap_taken = 1'b1;
      if (trap_response && kill_window) trap_response_in_kill <= 1'b1;

      // issue_ready_o is low only for a full queue, inside a kill and in the
      // first cycle after reset
      if (issue_valid_i && !issue_ready_i && !kill_window && edges_since_release > 0)
        issue_queue_full <= 1'b1;

      // Kill, as the ports show the state of the block
      if (kill_i && !kill_window) begin
        if (issue_valid_i && !issue_ready_i && edges_since_release > 0)
          kill_issue_queue_full <= 1'b1;
        if (pending.size() == 0) kill_issue_queue_empty <= 1'b1;
        kill_after_trap <= trap_taken;
        kill_with_trap_response <= trap_response;
        kill_tlb_request_presented <= tlb_req_valid_i && !tlb_req_ready_i;
        kill_tlb_responses_owed <= tlb_requests > 0;
        kill_axi_reads_outstanding <= axi_reads > 0;
        kill_axi_writes_outstanding <= axi_writes > 0;
        kill_response_held <= resp_valid_i && !resp_ready_i;
        kill_issue_discarded <= issue_taken;
        kill_response_transferred <= response_taken;
        kill_classes.delete();
        foreach (pending[k]) kill_classes.push_back(kind_class(pending[k]));
        kill_answered = 0;
        kill_window = 1'b1;
      end
      if (kill_done_i) begin
        foreach (kill_classes[k]) kill_outcome.sample(kill_classes[k], k < kill_answered, k == 0);
        kill_classes.delete();
        kill_window = 1'b0;
        trap_taken = 1'b0;
      end

      if (issue_taken && !kill_i) pending.push_back(issue_i);
      if (kill_done_i) pending.delete();

      // Outstanding transfers and their limits
      response_held = resp_valid_i && !resp_ready_i;
      if (ar_valid_i && ar_ready_i) begin
        axi_reads++;
        if (ends_at_4k(ar_i.addr, ar_i.len)) read_burst_ends_at_4k <= 1'b1;
      end
      if (r_valid_i && r_ready_i && r_i.last) axi_reads--;
      if (aw_valid_i && aw_ready_i) begin
        axi_writes++;
        if (ends_at_4k(aw_i.addr, aw_i.len)) write_burst_ends_at_4k <= 1'b1;
      end
      if (b_valid_i && b_ready_i) axi_writes--;
      if (tlb_req_valid_i && tlb_req_ready_i) tlb_requests++;
      if (tlb_rsp_valid_i) begin
        tlb_requests--;
        if (tlb_rsp_i.huge && tlb_rsp_i.status == TLB_OK) huge_page_translation <= 1'b1;
      end
      if (axi_reads >= AXI_MAX_READS) axi_reads_all_ids <= 1'b1;
      if (axi_writes >= AXI_MAX_WRITES) axi_writes_all <= 1'b1;
      if (tlb_requests >= TLB_MAX_OUTSTANDING) tlb_requests_all <= 1'b1;

      // Bus errors
      read_error_now = r_valid_i && r_ready_i && r_i.resp != AXI_RESP_OKAY;
      write_error_now = b_valid_i && b_ready_i && b_i.resp != AXI_RESP_OKAY;
      if (read_error_now) read_error <= 1'b1;
      if (write_error_now) write_error <= 1'b1;
      if ((read_error_now || write_error_now) && bus_err_irq_i) error_while_irq_high <= 1'b1;
      if ((read_error_now || write_error_now) && bus_err_clear_i) clear_with_new_error <= 1'b1;
    end
  end

  // ------------------------------------------------------------------
  // Cover properties

  c1_seg8_resume_mid_register: cover property (@(posedge clk_i) seg8_resume_mid_register);
  c2_ff_fault_element0: cover property (@(posedge clk_i) ff_fault_element0);
  c2_ff_trim_element5: cover property (@(posedge clk_i) ff_trim_element5);
  c2_ff_trim_at_vstart: cover property (@(posedge clk_i) ff_trim_at_vstart);
  c5_masked_mu_vl0_arith: cover property (@(posedge clk_i) masked_mu_vl0_arith);
  c5_masked_mu_vl0_mem: cover property (@(posedge clk_i) masked_mu_vl0_mem);
  c5_masked_mu_vstart_eq_vl_mem: cover property (@(posedge clk_i) masked_mu_vstart_eq_vl_mem);
  c5_masked_mu_vstart_gt_vl_mem: cover property (@(posedge clk_i) masked_mu_vstart_gt_vl_mem);
  c8_kill_issue_queue_full: cover property (@(posedge clk_i) kill_issue_queue_full);
  c8_kill_issue_queue_empty: cover property (@(posedge clk_i) kill_issue_queue_empty);
  c8_kill_after_trap: cover property (@(posedge clk_i) kill_after_trap);
  c8_kill_with_trap_response: cover property (@(posedge clk_i) kill_with_trap_response);
  c8_kill_tlb_request_presented: cover property (@(posedge clk_i) kill_tlb_request_presented);
  c8_kill_tlb_responses_owed: cover property (@(posedge clk_i) kill_tlb_responses_owed);
  c8_kill_axi_reads_outstanding: cover property (@(posedge clk_i) kill_axi_reads_outstanding);
  c8_kill_axi_writes_outstanding: cover property (@(posedge clk_i) kill_axi_writes_outstanding);
  c8_kill_response_held: cover property (@(posedge clk_i) kill_response_held);
  c8_kill_issue_discarded: cover property (@(posedge clk_i) kill_issue_discarded);
  c8_kill_response_transferred: cover property (@(posedge clk_i) kill_response_transferred);
  c8_trap_response_in_kill: cover property (@(posedge clk_i) trap_response_in_kill);
  c9_reset_insns_in_flight: cover property (@(posedge clk_i) reset_insns_in_flight);
  c9_reset_axi_reads_outstanding: cover property (@(posedge clk_i) reset_axi_reads_outstanding);
  c9_reset_axi_writes_outstanding: cover property (@(posedge clk_i) reset_axi_writes_outstanding);
  c9_reset_tlb_requests_outstanding:
  cover property (@(posedge clk_i) reset_tlb_requests_outstanding);
  c9_reset_response_held: cover property (@(posedge clk_i) reset_response_held);
  c9_issue_first_cycle_after_reset: cover property (@(posedge clk_i) issue_first_cycle_after_reset);
  c10_issue_queue_full: cover property (@(posedge clk_i) issue_queue_full);
  c10_axi_reads_all_ids: cover property (@(posedge clk_i) axi_reads_all_ids);
  c10_axi_writes_all: cover property (@(posedge clk_i) axi_writes_all);
  c10_tlb_requests_all: cover property (@(posedge clk_i) tlb_requests_all);
  c10_read_burst_ends_at_4k: cover property (@(posedge clk_i) read_burst_ends_at_4k);
  c10_write_burst_ends_at_4k: cover property (@(posedge clk_i) write_burst_ends_at_4k);
  c10_huge_page_translation: cover property (@(posedge clk_i) huge_page_translation);
  c11_read_error: cover property (@(posedge clk_i) read_error);
  c11_write_error: cover property (@(posedge clk_i) write_error);
  c11_error_while_irq_high: cover property (@(posedge clk_i) error_while_irq_high);
  c11_clear_with_new_error: cover property (@(posedge clk_i) clear_with_new_error);

endmodule

bind tb_top tb_top_cover u_cover (
  .clk_i          (clk),
  .rst_ni         (rst_n),
  .issue_valid_i  (issue_valid),
  .issue_ready_i  (issue_ready),
  .issue_i        (issue),
  .kill_i         (kill),
  .kill_done_i    (kill_done),
  .resp_valid_i   (resp_valid),
  .resp_ready_i   (resp_ready),
  .resp_i         (resp),
  .tlb_req_valid_i(tlb_req_valid),
  .tlb_req_ready_i(tlb_req_ready),
  .tlb_rsp_valid_i(tlb_rsp_valid),
  .tlb_rsp_i      (tlb_rsp),
  .ar_valid_i     (ar_valid),
  .ar_ready_i     (ar_ready),
  .ar_i           (ar),
  .r_valid_i      (r_valid),
  .r_ready_i      (r_ready),
  .r_i            (r),
  .aw_valid_i     (aw_valid),
  .aw_ready_i     (aw_ready),
  .aw_i           (aw),
  .b_valid_i      (b_valid),
  .b_ready_i      (b_ready),
  .b_i            (b),
  .bus_err_irq_i  (bus_err_irq),
  .bus_err_clear_i(bus_err_clear)
);
