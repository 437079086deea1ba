// Unit testbench of mvu_lsu_addr and mvu_lsu_data
module tb_lsu
  import mvu_pkg::*;
#(
    // Load rings of the data unit; smaller rings run in their own benches
    parameter int unsigned LOAD_RUN_DEPTH   = 32,
    parameter int unsigned LOAD_ISSUE_DEPTH = 8,
    parameter int unsigned LOAD_PERM_DEPTH  = 8
);

  localparam int unsigned MaxCycles = 400000;
  localparam longint unsigned Va4k = 64'h0000_0000_1000_0000;
  localparam longint unsigned Va2m = 64'h0000_0000_4000_0000;
  localparam longint unsigned Pa2m = 64'h0000_0020_0000_0000;
  localparam int unsigned Pages4k = 16;
  localparam int unsigned OperandPlaces = 3;

  typedef enum int {
    OP_NORMAL,
    OP_WHOLE,
    OP_MASK,
    OP_FF
  } kind_e;

  typedef struct {
    bit              store;
    kind_e           kind;
    int              eew;
    bit              vm;
    int              vd;
    int              regs;
    longint unsigned base;
    int              evl;
    int              vstart;
    // Strided, indexed and segment accesses; eew is the data width, which
    // is SEW for indexed access
    mop_e            mop;
    int              nf;
    int              sew;
    int              lmul;
    int              emul8;
    int              index_eew;
    int              index_emul8;
    longint unsigned stride;
    int              vs2;
    // Progress
    bit              dispatched;
    bit              flushed;
    int              flushes;
    int              slot;
    bit              pp_seen;
    pp_kind_e        pp_kind;
    int              pp_elem;
  } insn_t;

  typedef struct {
    bit              fault;
    pp_kind_e        kind;
    cause_e          cause;
    longint unsigned tval;
    int              elem;
    int              field;
  } expect_t;

  // Clock, reset and run control
  logic clk = 1'b0;
  // Reset starts released so that asserting it makes a real edge
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  int unsigned cycle = 0;
  string test_name;
  int unsigned seed;
  longint unsigned rng_state;

  function automatic int unsigned rnd(int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (range == 0) ? 0 : int'((rng_state >> 11) % range);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  task automatic fail(string reason);
    $display("TEST FAILED: %s (cycle %0d)", reason, cycle);
    $fatal(1, "%s", reason);
  endtask

  // Knobs set per test
  int unsigned mem_lat_min = 20, mem_lat_max = 200;
  int unsigned tlb_lat_max = 30;
  int unsigned ready_percent = 75;
  int unsigned rq_ready_percent = 75;
  int unsigned kill_permille = 4;
  int unsigned vrf_lat_max = 4;
  int unsigned err_percent = 0;
  int unsigned b_extra = 0;
  bit fixed_memory = 0;
  int unsigned fixed_latency = 40;
  bit random_kills = 0;
  bit random_clears = 0;
  int unsigned dispatch_percent = 80;

  // DUT
  logic disp_valid, disp_ready;
  disp_t  disp;
  flush_t flush;
  logic   kill;
  logic   core_kill;
  logic kill_busy, addr_idle, data_idle;
  logic tlb_req_valid, tlb_req_ready;
  tlb_req_t tlb_req;
  logic tlb_rsp_valid;
  tlb_rsp_t tlb_rsp;
  logic prepass_valid;
  prepass_t prepass;
  logic [NUM_RQ-1:0] rq_valid, rq_ready, opnd_valid, opnd_ready;
  op_req_t rq  [NUM_RQ];
  opnd_t   opnd[NUM_RQ];
  logic txn_valid, txn_ready;
  mem_txn_t txn;
  logic moved_valid;
  logic [SLOT_W-1:0] moved_slot;
  logic wr_valid, wr_ready;
  wr_req_t wr;
  logic cpl_valid;
  cpl_t cpl;
  logic ar_valid, ar_ready, r_valid, r_ready, aw_valid, aw_ready, w_valid, w_ready;
  logic b_valid, b_ready;
  axi_ar_t ar;
  axi_r_t  r;
  axi_aw_t aw;
  axi_w_t  w;
  axi_b_t  b;
  logic irq, irq_clear;
  logic [PADDR_W-1:0] irq_addr;

  mvu_lsu_addr u_addr (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .disp_valid_i   (disp_valid),
      .disp_ready_o   (disp_ready),
      .disp_i         (disp),
      .flush_i        (flush),
      .kill_busy_o    (kill_busy),
      .idle_o         (addr_idle),
      .tlb_req_valid_o(tlb_req_valid),
      .tlb_req_ready_i(tlb_req_ready),
      .tlb_req_o      (tlb_req),
      .tlb_rsp_valid_i(tlb_rsp_valid),
      .tlb_rsp_i      (tlb_rsp),
      .prepass_valid_o(prepass_valid),
      .prepass_o      (prepass),
      .px_rq_valid_o  (rq_valid[RQ_LPX]),
      .px_rq_ready_i  (rq_ready[RQ_LPX]),
      .px_rq_o        (rq[RQ_LPX]),
      .px_opnd_valid_i(opnd_valid[RQ_LPX]),
      .px_opnd_ready_o(opnd_ready[RQ_LPX]),
      .px_opnd_i      (opnd[RQ_LPX]),
      .dx_rq_valid_o  (rq_valid[RQ_LDX]),
      .dx_rq_ready_i  (rq_ready[RQ_LDX]),
      .dx_rq_o        (rq[RQ_LDX]),
      .dx_opnd_valid_i(opnd_valid[RQ_LDX]),
      .dx_opnd_ready_o(opnd_ready[RQ_LDX]),
      .dx_opnd_i      (opnd[RQ_LDX]),
      .txn_valid_o    (txn_valid),
      .txn_ready_i    (txn_ready),
      .txn_o          (txn)
  );

  mvu_lsu_data #(
      .RUN_DEPTH  (LOAD_RUN_DEPTH),
      .ISSUE_DEPTH(LOAD_ISSUE_DEPTH),
      .PERM_DEPTH (LOAD_PERM_DEPTH)
  ) u_data (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .kill_i         (core_kill),
      .flush_i        (flush),
      .txn_valid_i    (txn_valid),
      .txn_ready_o    (txn_ready),
      .txn_i          (txn),
      .moved_valid_o  (moved_valid),
      .moved_slot_o   (moved_slot),
      .lw_rq_valid_o  (rq_valid[RQ_LDW]),
      .lw_rq_ready_i  (rq_ready[RQ_LDW]),
      .lw_rq_o        (rq[RQ_LDW]),
      .lw_opnd_valid_i(opnd_valid[RQ_LDW]),
      .lw_opnd_ready_o(opnd_ready[RQ_LDW]),
      .lw_opnd_i      (opnd[RQ_LDW]),
      .sd_rq_valid_o  (rq_valid[RQ_STD]),
      .sd_rq_ready_i  (rq_ready[RQ_STD]),
      .sd_rq_o        (rq[RQ_STD]),
      .sd_opnd_valid_i(opnd_valid[RQ_STD]),
      .sd_opnd_ready_o(opnd_ready[RQ_STD]),
      .sd_opnd_i      (opnd[RQ_STD]),
      .wr_valid_o     (wr_valid),
      .wr_ready_i     (wr_ready),
      .wr_o           (wr),
      .cpl_valid_o    (cpl_valid),
      .cpl_o          (cpl),
      .axi_ar_valid_o (ar_valid),
      .axi_ar_ready_i (ar_ready),
      .axi_ar_o       (ar),
      .axi_r_valid_i  (r_valid),
      .axi_r_ready_o  (r_ready),
      .axi_r_i        (r),
      .axi_aw_valid_o (aw_valid),
      .axi_aw_ready_i (aw_ready),
      .axi_aw_o       (aw),
      .axi_w_valid_o  (w_valid),
      .axi_w_ready_i  (w_ready),
      .axi_w_o        (w),
      .axi_b_valid_i  (b_valid),
      .axi_b_ready_o  (b_ready),
      .axi_b_i        (b),
      .bus_err_irq_o  (irq),
      .bus_err_addr_o (irq_addr),
      .bus_err_clear_i(irq_clear),
      .idle_o         (data_idle)
  );

  tb_coverage_reset u_coverage_reset (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // Unused requester channels of this pair
  for (genvar index = 0; index < NUM_RQ; index++) begin : g_unused_rq
    if (index != RQ_LPX && index != RQ_LDX && index != RQ_LDW && index != RQ_STD) begin : g_tie
      assign rq_valid[index] = 1'b0;
      assign rq[index] = '0;
      assign opnd_ready[index] = 1'b0;
    end
  end

  // ------------------------------------------------------------------------
  // Memory image, page table and register file image
  // ------------------------------------------------------------------------
  byte unsigned mem[longint unsigned];
  byte unsigned ref_mem[longint unsigned];
  byte unsigned vrf[2048];
  byte unsigned ref_vrf[2048];

  typedef struct {
    longint unsigned ppn;
    tlb_status_e     status;
  } pte_t;

  pte_t map4k[longint unsigned];
  pte_t map2m[longint unsigned];

  function automatic byte unsigned fresh_byte(longint unsigned pa);
    longint unsigned mixed;
    mixed = pa * 64'h9e37_79b9_7f4a_7c15;
    return byte'(mixed >> 56);
  endfunction

  function automatic byte unsigned mem_read(longint unsigned pa);
    return mem.exists(pa) ? mem[pa] : fresh_byte(pa);
  endfunction

  function automatic byte unsigned ref_read(longint unsigned pa);
    return ref_mem.exists(pa) ? ref_mem[pa] : fresh_byte(pa);
  endfunction

  // Translation of one virtual address as the TLB model answers it
  function automatic bit translate(longint unsigned va, output longint unsigned pa,
                                   output tlb_status_e status, output bit huge_page,
                                   output longint unsigned ppn);
    longint unsigned vpn;
    vpn = va >> 12;
    huge_page = 0;
    if (map2m.exists(vpn >> 9)) begin
      status = map2m[vpn>>9].status;
      ppn = map2m[vpn>>9].ppn | (vpn & 511);
      pa = (map2m[vpn>>9].ppn << 12) | (va & 64'h1f_ffff);
      huge_page = 1;
    end else if (map4k.exists(vpn)) begin
      status = map4k[vpn].status;
      ppn = map4k[vpn].ppn;
      pa = (ppn << 12) | (va & 64'hfff);
    end else begin
      status = TLB_PAGE_FAULT;
      ppn = 0;
      pa = 0;
    end
    return status == TLB_OK;
  endfunction

  function automatic bit mask_bit(input byte unsigned image[2048], int elem);
    return image[elem/8][elem%8];
  endfunction

  // Index values are zero-extended and the address sums wrap at 64 bits
  function automatic longint unsigned elem_index(insn_t insn, int elem);
    int bytes;
    longint unsigned value;
    bytes = 1 << insn.index_eew;
    value = 0;
    for (int part = 0; part < bytes; part++) begin
      value |= 64'(ref_vrf[(insn.vs2 * 64 + elem * bytes + part) % 2048]) << (8 * part);
    end
    return value;
  endfunction

  function automatic longint unsigned field_va(insn_t insn, int elem, int field);
    int bytes;
    bytes = 1 << insn.eew;
    case (insn.mop)
      MOP_STRIDED: return insn.base + 64'(elem) * insn.stride + 64'(field * bytes);
      MOP_INDEX_U, MOP_INDEX_O: return insn.base + elem_index(insn, elem) + 64'(field * bytes);
      default: return insn.base + 64'(elem * insn.nf + field) * 64'(bytes);
    endcase
  endfunction

  // Expected pre-pass result, element by element as the specification walks
  function automatic expect_t expect_of(insn_t insn);
    expect_t result;
    int bytes;
    result.fault = 0;
    result.kind = PP_CLEAR;
    result.cause = CAUSE_LD_PAGE;
    result.tval = 0;
    result.elem = 0;
    result.field = 0;
    bytes = 1 << insn.eew;
    for (int elem = insn.vstart; elem < insn.evl; elem++) begin
      if (!insn.vm && !mask_bit(ref_vrf, elem)) continue;
      // Within a segment the fields go in order
      for (int field = 0; field < insn.nf; field++) begin
        longint unsigned va, pa, ppn;
        tlb_status_e status;
        bit huge_page;
        va = field_va(insn, elem, field);
        if (va % bytes != 0) begin
          result.fault = 1;
          result.cause = insn.store ? CAUSE_ST_MISALIGN : CAUSE_LD_MISALIGN;
        end else if (!translate(va, pa, status, huge_page, ppn)) begin
          result.fault = 1;
          if (status == TLB_PAGE_FAULT) begin
            result.cause = insn.store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
          end else begin
            result.cause = insn.store ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
          end
        end
        if (result.fault) begin
          result.tval = va;
          result.elem = elem;
          result.field = field;
          result.kind = (insn.kind == OP_FF && elem != 0) ? PP_TRIM : PP_FAULT;
          return result;
        end
      end
    end
    return result;
  endfunction

  // Reference execution of one instruction
  function automatic void ref_execute(insn_t insn);
    expect_t expected;
    int bytes, limit;
    expected = expect_of(insn);
    bytes = 1 << insn.eew;
    limit = expected.fault ? expected.elem : insn.evl;

    // The fields below a faulting field of its segment are done too
    for (int elem = insn.vstart; elem <= limit && elem < insn.evl; elem++) begin
      int fields;
      if (!insn.vm && !mask_bit(ref_vrf, elem)) continue;
      fields = elem == limit ? expected.field : insn.nf;
      for (int field = 0; field < fields; field++) begin
        for (int part = 0; part < bytes; part++) begin
          longint unsigned va, pa, ppn;
          tlb_status_e status;
          bit huge_page;
          int reg_byte;
          va = field_va(insn, elem, field) + 64'(part);
          void'(translate(va, pa, status, huge_page, ppn));
          reg_byte = (insn.vd + field * insn.regs) * 64 + elem * bytes + part;
          if (insn.store) ref_mem[pa] = ref_vrf[reg_byte];
          else ref_vrf[reg_byte] = ref_read(pa);
        end
      end
    end
  endfunction

  // ------------------------------------------------------------------------
  // Program
  // ------------------------------------------------------------------------
  insn_t prog[$];
  int next_insn = 0;

  function automatic void setup_pages();
    longint unsigned ppn;
    map4k.delete();
    map2m.delete();
    // Sixteen 4 KiB pages on scattered frames, then an unmapped hole
    for (int page = 0; page < Pages4k; page++) begin
      ppn = 64'h80000 + 64'(page * 7 + rnd(3) * 200);
      map4k[(Va4k>>12)+page] = '{ppn, TLB_OK};
    end
    // Two 2 MiB pages
    map2m[Va2m>>21] = '{Pa2m >> 12, TLB_OK};
    map2m[(Va2m>>21)+1] = '{(Pa2m >> 12) + 512 * 3, TLB_OK};
  endfunction

  function automatic insn_t blank_insn();
    insn_t insn;
    insn.store = 0;
    insn.kind = OP_NORMAL;
    insn.eew = 0;
    insn.vm = 1;
    insn.vd = 0;
    insn.regs = 1;
    insn.base = 0;
    insn.evl = 0;
    insn.vstart = 0;
    insn.mop = MOP_UNIT;
    insn.nf = 1;
    insn.sew = 0;
    insn.lmul = 0;
    insn.emul8 = 8;
    insn.index_eew = 0;
    insn.index_emul8 = 8;
    insn.stride = 0;
    insn.vs2 = 0;
    insn.dispatched = 0;
    insn.flushed = 0;
    insn.flushes = 0;
    insn.slot = 0;
    insn.pp_seen = 0;
    insn.pp_kind = PP_CLEAR;
    insn.pp_elem = 0;
    return insn;
  endfunction

  function automatic int evl_bytes(insn_t insn);
    return insn.evl << insn.eew;
  endfunction

  function automatic insn_t random_insn(int window_pages);
    insn_t insn;
    int bytes, vlmax, choice, span;
    insn = blank_insn();
    insn.store = chance(45);
    choice = rnd(100);
    insn.kind = choice < 70 ? OP_NORMAL : choice < 80 ? OP_WHOLE : choice < 90 ? OP_MASK : OP_FF;
    if (insn.kind == OP_FF && insn.store) insn.kind = OP_NORMAL;
    insn.eew = rnd(4);
    insn.vm  = 1;
    case (insn.kind)
      OP_WHOLE: begin
        insn.regs = 1 << rnd(4);
        insn.evl  = (insn.regs * 64) >> insn.eew;
      end
      OP_MASK: begin
        insn.eew  = 0;
        insn.regs = 1;
        insn.evl  = (rnd(513) + 7) / 8;
      end
      default: begin
        insn.regs = 1 << rnd(4);
        vlmax = (insn.regs * 64) >> insn.eew;
        insn.evl = chance(30) ? vlmax : rnd(vlmax + 1);
        insn.vm = chance(50);
      end
    endcase
    insn.vstart = chance(20) ? rnd(insn.evl + 2) : 0;
    do begin
      insn.vd = insn.regs * rnd(32 / insn.regs);
    end while (!insn.store && insn.vd == 0);
    bytes = 1 << insn.eew;
    span  = insn.evl * bytes;
    if (chance(80)) begin
      insn.base = Va4k + ((64'(rnd(window_pages * 4096 - span + 1))) & ~64'(bytes - 1));
    end else begin
      insn.base = Va2m + 64'h1f_f000 + ((64'(rnd(8192 - span + 1))) & ~64'(bytes - 1));
    end
    return insn;
  endfunction

  function automatic insn_t make_insn(bit store, kind_e kind, int eew, int regs, int vd,
                                      longint unsigned base, int evl, int vstart, bit vm);
    insn_t insn;
    insn = blank_insn();
    insn.store = store;
    insn.kind = kind;
    insn.eew = eew;
    insn.regs = regs;
    insn.vd = vd;
    insn.base = base;
    insn.evl = evl;
    insn.vstart = vstart;
    insn.vm = vm;
    return insn;
  endfunction

  function automatic uop_t uop_of(insn_t insn);
    uop_t uop;
    int first_group, groups;
    uop = '0;
    uop.unit = UNIT_LSU;
    uop.op = insn.store ? OP_W'(LSU_STORE) : OP_W'(LSU_LOAD);
    uop.vl = VL_W'(insn.evl);
    uop.vstart = VSTART_W'(insn.vstart);
    uop.vm = insn.vm;
    uop.vd = VREG_W'(insn.vd);
    uop.scalar = insn.base;
    uop.mem.mop = MOP_UNIT;
    uop.mem.umop = insn.kind == OP_WHOLE ? UMOP_WHOLE : insn.kind == OP_MASK ? UMOP_MASK :
        insn.kind == OP_FF ? UMOP_FF : UMOP_NORMAL;
    uop.mem.nf = insn.kind == OP_WHOLE ? 3'(insn.regs - 1) : 3'd0;
    uop.mem.eew = vsew_e'(insn.eew);
    first_group = insn.vd * 2;
    groups = (evl_bytes(insn) + 31) / 32;
    for (int group = first_group; group < first_group + groups; group++) begin
      if (insn.store) uop.rd_groups[group] = 1'b1;
      else uop.wr_groups[group] = 1'b1;
    end
    if (!insn.vm) uop.rd_groups[1:0] = 2'b11;
    if (insn.mop != MOP_UNIT || insn.nf > 1) uop = mode_uop(insn, uop);
    return uop;
  endfunction

  // Fields of a strided, indexed or segment access. Each field covers its
  // EMUL registers, and only the first group of a fractional one.
  function automatic uop_t mode_uop(insn_t insn, uop_t uop);
    bit indexed;
    indexed = insn.mop == MOP_INDEX_U || insn.mop == MOP_INDEX_O;
    uop.sew = vsew_e'(insn.sew);
    uop.lmul = vlmul_e'(insn.lmul);
    uop.eew_d = vsew_e'(insn.eew);
    uop.eew_a = SEW_64;
    uop.eew_b = vsew_e'(indexed ? insn.index_eew : insn.eew);
    uop.src_a = SRC_SCALAR;
    uop.vs2 = VREG_W'(insn.vs2);
    uop.rs2 = insn.stride;
    uop.mem.mop = insn.mop;
    uop.mem.nf = 3'(insn.nf - 1);
    uop.mem.eew = vsew_e'(indexed ? insn.index_eew : insn.eew);
    uop.rd_groups = '0;
    uop.wr_groups = '0;
    for (int field = 0; field < insn.nf; field++) begin
      for (int group = 0; group < 2 * insn.regs; group++) begin
        int index;
        if (insn.emul8 < 8 && group != 0) continue;
        index = (insn.vd + field * insn.regs) * 2 + group;
        if (insn.store) uop.rd_groups[index] = 1'b1;
        else uop.wr_groups[index] = 1'b1;
      end
    end
    if (indexed) begin
      int index_regs;
      index_regs = insn.index_emul8 < 8 ? 1 : insn.index_emul8 / 8;
      for (int group = 0; group < 2 * index_regs; group++) begin
        if (insn.index_emul8 < 8 && group != 0) continue;
        uop.rd_groups[insn.vs2*2+group] = 1'b1;
      end
    end
    if (!insn.vm) uop.rd_groups[1:0] = 2'b11;
    return uop;
  endfunction

  // ------------------------------------------------------------------------
  // Sequencer stub
  // ------------------------------------------------------------------------
  bit slot_valid[NUM_SLOTS];
  int slot_insn[NUM_SLOTS];
  longint slot_age[NUM_SLOTS];
  bit slot_cleared[NUM_SLOTS];
  bit slot_fault[NUM_SLOTS];
  bit slot_moved[NUM_SLOTS];
  logic [NUM_GROUPS-1:0] slot_dst[NUM_SLOTS];
  logic [NUM_GROUPS-1:0] slot_rd_pend[NUM_SLOTS];
  logic [NUM_GROUPS-1:0] slot_written[NUM_SLOTS];
  logic [NUM_GROUPS-1:0] slot_granted[NUM_SLOTS];
  longint age_counter = 0;
  bit trap_hold = 0;
  bit killing = 0;
  bit kill_pending = 0;
  int kill_timer = -1;
  int presented = -1;
  int unsigned kills_done = 0;
  int unsigned faults_seen = 0;
  int unsigned last_fault_rsp_cycle = 0;
  int unsigned max_fault_latency = 0;
  bit dispatch_enable = 1;
  longint unsigned slot_busy_sum = 0;
  longint unsigned life_sum[2] = '{0, 0};
  int unsigned life_count[2] = '{0, 0};
  int unsigned slot_start[NUM_SLOTS];

  function automatic bit older(int first, int second);
    return slot_age[first] < slot_age[second];
  endfunction

  function automatic int commit_pointer();
    int pointer;
    pointer = -1;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_valid[slot] && !slot_cleared[slot] && (pointer < 0 || older(slot, pointer))) begin
        pointer = slot;
      end
    end
    return pointer;
  endfunction

  function automatic logic [NUM_SLOTS-1:0] flush_slots();
    logic [NUM_SLOTS-1:0] slots;
    int pointer;
    slots   = '0;
    pointer = commit_pointer();
    if (pointer >= 0) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot_valid[slot] && older(pointer, slot)) slots[slot] = 1'b1;
      end
      if (!(slot_moved[pointer] || slot_fault[pointer])) slots[pointer] = 1'b1;
    end
    return slots;
  endfunction

  function automatic int free_slot();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (!slot_valid[slot]) return slot;
    end
    return -1;
  endfunction

  function automatic bit any_slot_valid();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_valid[slot]) return 1;
    end
    return 0;
  endfunction

  // A request of a flushed slot may be presented in the kill cycle only
  int unsigned flushed_requests = 0;

  task automatic check_request_slots(logic [NUM_SLOTS-1:0] flushed);
    foreach (rq_valid[index]) begin
      if (rq_valid[index] && flushed[rq[index].slot]) flushed_requests++;
      if (rq_valid[index] && !slot_valid[rq[index].slot] && !flushed[rq[index].slot]) begin
        fail($sformatf("requester %0d presents a request of gone slot %0d", index, rq[index].slot));
      end
    end
  endtask

  // Hazard check of a request against every older slot
  function automatic bit request_clear(op_req_t request);
    int slot;
    logic [NUM_GROUPS-1:0] reads, writes;
    slot   = request.slot;
    reads  = '0;
    writes = '0;
    if (request.a.valid && request.a.read) reads[request.a.group] = 1'b1;
    if (request.mask_valid) reads[request.mask_base/256] = 1'b1;
    if (request.dst_valid) writes[request.dst_group] = 1'b1;
    for (int other = 0; other < NUM_SLOTS; other++) begin
      if (other == slot || !slot_valid[other] || !older(other, slot)) continue;
      if (((reads | writes) & slot_dst[other] & ~slot_written[other]) != '0) return 0;
      if ((writes & slot_rd_pend[other]) != '0) return 0;
    end
    return 1;
  endfunction

  typedef struct {
    opnd_t       data;
    int unsigned ready_at;
  } opnd_entry_t;

  op_req_t rq_queue[NUM_RQ][$];
  opnd_entry_t opnd_queue[NUM_RQ][$];

  function automatic opnd_t answer(op_req_t request);
    opnd_t result;
    result = '0;
    result.slot = request.slot;
    result.ctx = request.ctx;
    if (request.a.valid) begin
      for (int index = 0; index < GROUP_BYTES; index++) begin
        result.a[8*index+:8] = vrf[request.a.group*32+index];
      end
    end
    if (request.mask_valid) begin
      for (int index = 0; index < MASK_STEP_W; index++) begin
        result.mask[index] = mask_bit(vrf, int'(request.mask_base) + index);
      end
    end
    return result;
  endfunction

  // ------------------------------------------------------------------------
  // TLB model
  // ------------------------------------------------------------------------
  typedef struct {
    tlb_req_t    req;
    int unsigned ready_at;
  } tlb_entry_t;

  tlb_entry_t tlb_queue[$];
  int unsigned tlb_last_at = 0;
  int unsigned tlb_requests = 0;

  // ------------------------------------------------------------------------
  // AXI memory model
  // ------------------------------------------------------------------------
  // A byte written between a read's address and its data beat is returned
  // poisoned, because correct ordering never lets a load use such a byte
  typedef struct {
    axi_ar_t     req;
    int unsigned ready_at;
    int          sent;
    bit          error;
    bit          dirty[int];
  } read_burst_t;

  typedef struct {
    axi_aw_t            req;
    int                 received;
    logic [GROUP_W-1:0] data[$];
    logic [31:0]        strb[$];
    int unsigned        ready_at;
    bit                 error;
  } write_burst_t;

  read_burst_t reads[$];
  write_burst_t writes[$];
  int r_current = -1;
  int unsigned r_beats = 0, w_beats = 0;
  int unsigned first_ar_cycle = 0, last_r_cycle = 0, first_aw_cycle = 0, last_w_cycle = 0;
  // Requests and open cycles up to the last request, where the bus takes a
  // request and ids or write places are left
  int unsigned ar_count = 0, ar_open = 0, ar_open_at_last = 0;
  int unsigned aw_count = 0, aw_open = 0, aw_open_at_last = 0;
  int unsigned wr_count = 0;
  int unsigned b_last_at = 0;
  bit exp_irq = 0;
  longint unsigned exp_irq_addr = 0;
  int unsigned errors_sent = 0;

  function automatic bit crosses_4k(longint unsigned addr, int len);
    return ((addr & 64'hfff) + 64'(len + 1) * 32) > 4096;
  endfunction

  // ------------------------------------------------------------------------
  // Reset of the models together with the block
  // ------------------------------------------------------------------------
  task automatic reset_models();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_valid[slot] = 0;
    end
    foreach (rq_queue[index]) rq_queue[index].delete();
    foreach (opnd_queue[index]) opnd_queue[index].delete();
    tlb_queue.delete();
    reads.delete();
    writes.delete();
    r_current = -1;
    trap_hold = 0;
    killing = 0;
    kill_pending = 0;
    kill_timer = -1;
    presented = -1;
    exp_irq = 0;
  endtask

  // ------------------------------------------------------------------------
  // One clock of every model
  // ------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // Nothing may be offered or taken while in reset
      if (disp_ready || tlb_req_valid || prepass_valid || txn_valid || moved_valid || wr_valid ||
          cpl_valid || ar_valid || r_ready || aw_valid || w_valid || b_ready || irq ||
          (rq_valid != '0) || (opnd_ready != '0) || txn_ready) begin
        fail("valid or ready output high in reset");
      end
      disp_valid <= release_dispatch;
      if (release_dispatch) begin
        disp.slot <= '0;
        disp.uop  <= uop_of(prog[0]);
        presented = 0;
        first_after_reset = 1;
      end
      kill <= 1'b0;
      core_kill <= 1'b0;
      flush <= '0;
      tlb_req_ready <= 1'b0;
      tlb_rsp_valid <= 1'b0;
      rq_ready <= '0;
      opnd_valid <= '0;
      wr_ready <= 1'b0;
      ar_ready <= 1'b0;
      r_valid <= 1'b0;
      aw_ready <= 1'b0;
      w_ready <= 1'b0;
      b_valid <= 1'b0;
      irq_clear <= 1'b0;
    end else begin
      step_models();
    end
  end

  bit release_dispatch = 0;
  bit first_after_reset = 0;

  task automatic step_models();
    logic [NUM_SLOTS-1:0] flushed;
    bit kill_raised;
    flushed = '0;
    if (first_after_reset) begin
      if (!(disp_valid && disp_ready)) fail("dispatch not taken in the first cycle after reset");
      first_after_reset = 0;
      release_dispatch  = 0;
    end

    // Results of the previous cycle
    // A flushed instruction is issued again after the kill, as the core would
    if (kill) begin
      int retry[$];
      flushed = flush.slots;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (flushed[slot] && slot_valid[slot]) begin
          prog[slot_insn[slot]].flushed = 1;
          retry.push_back(slot_insn[slot]);
          slot_valid[slot] = 0;
        end
      end
      retry.sort();
      foreach (retry[index]) begin
        insn_t again;
        again = prog[retry[index]];
        again.dispatched = 0;
        again.flushed = 0;
        again.pp_seen = 0;
        again.flushes++;
        prog.insert(next_insn + index, again);
      end
    end

    if (prepass_valid) begin
      int slot;
      expect_t expected;
      slot = prepass.slot;
      if (flushed[slot]) begin
        // Sent in the kill cycle; the flush was computed without it
      end else if (!slot_valid[slot]) begin
        fail($sformatf("pre-pass result for free slot %0d", slot));
      end else begin
        expected = expect_of(prog[slot_insn[slot]]);
        if (prepass.kind != expected.kind ||
          (expected.fault && (prepass.cause != expected.cause || prepass.tval != expected.tval ||
                              int'(prepass.elem) != expected.elem))) begin
          fail($sformatf(
               "insn %0d pre-pass kind %0d cause %0d tval %h elem %0d, expected %0d %0d %h %0d",
               slot_insn[slot],
               prepass.kind,
               prepass.cause,
               prepass.tval,
               prepass.elem,
               expected.kind,
               expected.cause,
               expected.tval,
               expected.elem
               ));
        end
        prog[slot_insn[slot]].pp_seen = 1;
        if (prepass.kind == PP_FAULT) begin
          slot_fault[slot] = 1;
          trap_hold = 1;
          faults_seen++;
          if (!killing && kill_timer < 0) kill_timer = rnd(10);
          if (!(prepass.cause inside {CAUSE_LD_MISALIGN, CAUSE_ST_MISALIGN}) &&
            cycle - last_fault_rsp_cycle > max_fault_latency) begin
            max_fault_latency = cycle - last_fault_rsp_cycle;
          end
        end else begin
          slot_cleared[slot] = 1;
        end
      end
    end

    if (moved_valid) begin
      if (!slot_valid[moved_slot]) fail("moved for a free slot");
      slot_moved[moved_slot] = 1;
    end

    if (cpl_valid && !flushed[cpl.slot]) begin
      if (!slot_valid[cpl.slot]) fail("completion for a free slot");
      if (!prog[slot_insn[cpl.slot]].pp_seen) fail("completion before pre-pass result");
      life_sum[prog[slot_insn[cpl.slot]].store] += cycle - slot_start[cpl.slot];
      life_count[prog[slot_insn[cpl.slot]].store]++;
      slot_valid[cpl.slot] = 0;
    end

    if (disp_valid && disp_ready) begin
      int slot;
      slot = disp.slot;
      slot_valid[slot] = 1;
      slot_insn[slot] = presented;
      slot_age[slot] = age_counter++;
      slot_start[slot] = cycle;
      slot_cleared[slot] = 0;
      slot_fault[slot] = 0;
      slot_moved[slot] = 0;
      slot_dst[slot] = disp.uop.wr_groups;
      slot_rd_pend[slot] = disp.uop.rd_groups;
      slot_written[slot] = '0;
      slot_granted[slot] = '0;
      prog[presented].dispatched = 1;
      prog[presented].slot = slot;
      presented = -1;
      next_insn++;
    end

    for (int slot = 0; slot < NUM_SLOTS; slot++) slot_busy_sum += slot_valid[slot];

    // Register file writes
    if (wr_valid && wr_ready) begin
      wr_count++;
      if (!slot_valid[wr.slot] || prog[slot_insn[wr.slot]].store) fail("write from a bad slot");
      if (!slot_granted[wr.slot][wr.group]) fail("write without permission");
      if (wr.kind != WR_FULL) fail("load write is not WR_FULL");
      for (int index = 0; index < GROUP_BYTES; index++) begin
        if (wr.be[index]) vrf[wr.group*32+index] = wr.data[8*index+:8];
      end
      if (wr.last) slot_written[wr.slot][wr.group] = 1'b1;
    end

    // Requests into the stub
    check_request_slots(flushed);
    foreach (rq_valid[index]) begin
      if (rq_valid[index] && rq_ready[index]) rq_queue[index].push_back(rq[index]);
    end

    // Operands taken by the block
    foreach (opnd_valid[index]) begin
      if (opnd_valid[index] && opnd_ready[index]) void'(opnd_queue[index].pop_front());
    end

    // The register file drops the requests and operands of flushed slots at
    // the flush. Left queued, they would look live once the slot is reused.
    if (kill) begin
      foreach (rq_queue[index]) begin
        for (int entry = rq_queue[index].size() - 1; entry >= 0; entry--) begin
          if (flushed[rq_queue[index][entry].slot]) rq_queue[index].delete(entry);
        end
        for (int entry = opnd_queue[index].size() - 1; entry >= 0; entry--) begin
          if (flushed[opnd_queue[index][entry].data.slot]) opnd_queue[index].delete(entry);
        end
      end
    end

    // Kill, and kill done once committed work is over. The core's kill comes
    // a cycle ahead of the flush, which is decided from the moves reported
    // up to the end of the kill cycle, as in mvu_seq.
    kill  <= 1'b0;
    core_kill <= 1'b0;
    flush <= '0;
    kill_raised = 0;
    if (kill_pending) begin
      kill_pending = 0;
      kill_raised = 1;
      kill <= 1'b1;
      flush.valid <= 1'b1;
      flush.slots <= flush_slots();
    end else if (kill_timer == 0 && !killing) begin
      core_kill <= 1'b1;
      kill_pending = 1;
      killing = 1;
      kills_done++;
      if (presented >= 0) presented = -1;
      kill_timer = -1;
    end else if (kill_timer > 0) begin
      kill_timer--;
    end
    if (killing && !kill_pending && !kill && !kill_busy && !any_slot_valid()) begin
      killing   = 0;
      trap_hold = 0;
    end
    // An ordered indexed load reads one element per memory latency and may
    // write nothing for thousands of cycles, so random kills pause once the
    // commit pointer has been flushed twice, to let it commit.
    if (random_kills && !killing && kill_timer < 0 && rnd(1000) < kill_permille &&
        !(commit_pointer() >= 0 && prog[slot_insn[commit_pointer()]].flushes >= 2)) begin
      kill_timer = 0;
    end

    // Hazard-checked forwarding, in order per requester
    foreach (rq_queue[index]) begin
      if (rq_queue[index].size() != 0) begin
        op_req_t request;
        request = rq_queue[index][0];
        if (!slot_valid[request.slot]) begin
          void'(rq_queue[index].pop_front());
        end else if (request_clear(request)) begin
          opnd_entry_t entry;
          void'(rq_queue[index].pop_front());
          if (request.a.valid && request.a.last) slot_rd_pend[request.slot][request.a.group] = 1'b0;
          if (request.mask_valid && request.mask_last) begin
            slot_rd_pend[request.slot][request.mask_base/256] = 1'b0;
          end
          if (request.dst_valid) slot_granted[request.slot][request.dst_group] = 1'b1;
          entry.data = answer(request);
          entry.ready_at = cycle + 1 + rnd(vrf_lat_max);
          opnd_queue[index].push_back(entry);
        end
      end
    end

    // Operands of flushed slots may vanish
    foreach (opnd_queue[index]) begin
      if (opnd_queue[index].size() != 0 && !slot_valid[opnd_queue[index][0].data.slot] &&
          !opnd_valid[index] && chance(
              50
          )) begin
        void'(opnd_queue[index].pop_front());
      end
    end

    foreach (opnd_queue[index]) begin
      if (opnd_queue[index].size() != 0 && opnd_queue[index][0].ready_at <= cycle) begin
        opnd_valid[index] <= 1'b1;
        opnd[index] <= opnd_queue[index][0].data;
      end else begin
        opnd_valid[index] <= 1'b0;
      end
    end

    // The sequencer takes no request of a flushed slot in the kill cycle.
    // The register file holds two operands per requester and one request
    // in collection, and a request waits while all three places are taken.
    foreach (rq_ready[index]) begin
      rq_ready[index] <= chance(rq_ready_percent) && !kill_raised &&
          rq_queue[index].size() + opnd_queue[index].size() < OperandPlaces;
    end
    wr_ready <= chance(ready_percent);

    // Dispatch
    if (presented < 0 && dispatch_enable && !trap_hold && !killing && kill_timer < 0 &&
        next_insn < prog.size() && free_slot() >= 0 && chance(
            dispatch_percent
        )) begin
      presented = next_insn;
      disp_valid <= 1'b1;
      disp.slot  <= SLOT_W'(free_slot());
      disp.uop   <= uop_of(prog[next_insn]);
    end else if (presented < 0 || kill_timer == 0) begin
      disp_valid <= 1'b0;
    end

    step_tlb();
    step_axi();
  endtask

  task automatic step_tlb();
    // kill_busy covers every request presented or owed a response
    if (!kill_busy && (tlb_queue.size() != 0 || tlb_req_valid || tlb_rsp_valid)) begin
      fail("TLB request outstanding while kill_busy is low");
    end
    if (tlb_req_valid && tlb_req_ready) begin
      tlb_entry_t  entry;
      int unsigned at;
      entry.req = tlb_req;
      at = cycle + 1 + rnd(tlb_lat_max);
      if (at <= tlb_last_at) at = tlb_last_at + 1;
      entry.ready_at = at;
      tlb_last_at = at;
      tlb_queue.push_back(entry);
      tlb_requests++;
    end
    tlb_req_ready <= chance(ready_percent);
    tlb_rsp_valid <= 1'b0;
    if (tlb_queue.size() != 0 && tlb_queue[0].ready_at <= cycle) begin
      tlb_entry_t entry;
      longint unsigned pa, ppn;
      tlb_status_e status;
      bit huge_page;
      entry = tlb_queue.pop_front();
      void'(translate({entry.req.vpn, 12'h0}, pa, status, huge_page, ppn));
      tlb_rsp_valid <= 1'b1;
      tlb_rsp.id <= entry.req.id;
      tlb_rsp.ppn <= PPN_W'(ppn);
      tlb_rsp.huge <= huge_page;
      tlb_rsp.status <= status;
      if (status != TLB_OK) last_fault_rsp_cycle = cycle + 1;
    end
  endtask

  task automatic step_axi();
    int outstanding_reads;
    bit error_seen;
    longint unsigned error_addr;
    if (ar_count != 0 && ar_ready && reads.size() < AXI_MAX_READS) ar_open++;
    if (aw_count != 0 && aw_ready && writes.size() < AXI_MAX_WRITES) aw_open++;

    // Read addresses
    if (ar_valid && ar_ready) begin
      read_burst_t burst;
      foreach (reads[index]) begin
        if (reads[index].req.id == ar.id) fail("read id reused while outstanding");
      end
      if (ar.size != 3'd5 || ar.burst != AXI_BURST_INCR) fail("read burst not INCR size 5");
      if (crosses_4k(ar.addr, int'(ar.len))) fail("read burst crosses 4 KiB");
      burst.req = ar;
      burst.ready_at = cycle +
          (fixed_memory ? fixed_latency : mem_lat_min + rnd(mem_lat_max - mem_lat_min + 1));
      burst.sent = 0;
      burst.error = chance(err_percent);
      reads.push_back(burst);
      if (r_beats == 0 && first_ar_cycle == 0) first_ar_cycle = cycle;
      if (ar_count == 0) ar_open = 1;
      ar_count++;
      ar_open_at_last = ar_open;
    end
    outstanding_reads = reads.size();
    if (outstanding_reads > AXI_MAX_READS) fail("more than 32 reads outstanding");

    // Read data, any id in any order
    error_seen = 0;
    if (r_valid && r_ready) begin
      r_beats++;
      last_r_cycle = cycle;
      if (r.resp != AXI_RESP_OKAY) begin
        errors_sent++;
        error_seen = 1;
        error_addr = reads[r_current].req.addr;
      end
      reads[r_current].sent++;
      if (reads[r_current].sent == int'(reads[r_current].req.len) + 1) reads.delete(r_current);
      r_current = -1;
    end
    if (r_current < 0) begin
      int eligible[$];
      foreach (reads[index]) begin
        if (reads[index].ready_at <= cycle) eligible.push_back(index);
      end
      if (eligible.size() != 0 && (fixed_memory || chance(85))) begin
        read_burst_t burst;
        longint unsigned addr;
        r_current = fixed_memory ? eligible[0] : eligible[rnd(eligible.size())];
        burst = reads[r_current];
        addr = burst.req.addr + 64'(burst.sent) * 32;
        r_valid <= 1'b1;
        r.id <= burst.req.id;
        for (int index = 0; index < 32; index++) begin
          byte unsigned value;
          value = mem_read(addr + 64'(index));
          if (burst.dirty.exists(burst.sent * 32 + index)) value = value ^ 8'ha5;
          r.data[8*index+:8] <= value;
        end
        r.resp <= burst.error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        r.last <= burst.sent == int'(burst.req.len);
      end else begin
        r_valid <= 1'b0;
      end
    end
    ar_ready <= fixed_memory || chance(ready_percent);

    // Write addresses and data
    if (aw_valid && aw_ready) begin
      write_burst_t burst;
      if (aw.id != '0) fail("write id not 0");
      if (aw.size != 3'd5 || aw.burst != AXI_BURST_INCR) fail("write burst not INCR size 5");
      if (crosses_4k(aw.addr, int'(aw.len))) fail("write burst crosses 4 KiB");
      burst.req = aw;
      burst.received = 0;
      burst.ready_at = 0;
      burst.error = chance(err_percent);
      writes.push_back(burst);
      if (writes.size() > AXI_MAX_WRITES) fail("more than 16 writes outstanding");
      if (first_aw_cycle == 0) first_aw_cycle = cycle;
      if (aw_count == 0) aw_open = 1;
      aw_count++;
      aw_open_at_last = aw_open;
    end
    if (w_valid && w_ready) begin
      int target;
      target = -1;
      foreach (writes[index]) begin
        if (target < 0 && writes[index].received <= int'(writes[index].req.len)) target = index;
      end
      if (target < 0) fail("write data without an address");
      writes[target].data.push_back(w.data);
      writes[target].strb.push_back(w.strb);
      writes[target].received++;
      w_beats++;
      last_w_cycle = cycle;
      if (w.last != (writes[target].received == int'(writes[target].req.len) + 1)) begin
        fail("write last does not match the burst length");
      end
      if (w.last) begin
        int unsigned at;
        at = cycle + b_extra +
            (fixed_memory ? fixed_latency : mem_lat_min + rnd(mem_lat_max - mem_lat_min + 1));
        if (at <= b_last_at) at = b_last_at + 1;
        writes[target].ready_at = at;
        b_last_at = at;
      end
    end
    aw_ready <= fixed_memory || chance(ready_percent);
    w_ready  <= fixed_memory || chance(ready_percent);

    // Write responses in order; the memory is updated when the response leaves
    if (b_valid && b_ready) begin
      write_burst_t burst;
      burst = writes.pop_front();
      foreach (burst.data[beat]) begin
        for (int index = 0; index < 32; index++) begin
          if (burst.strb[beat][index]) begin
            longint unsigned addr;
            addr = burst.req.addr + 64'(beat * 32 + index);
            mem[addr] = burst.data[beat][8*index+:8];
            foreach (reads[read]) begin
              if (addr >= reads[read].req.addr &&
                  addr < reads[read].req.addr + 64'(int'(reads[read].req.len) + 1) * 32) begin
                reads[read].dirty[int'(addr-reads[read].req.addr)] = 1;
              end
            end
          end
        end
      end
      if (burst.error) begin
        errors_sent++;
        if (!error_seen) error_addr = burst.req.addr;
        error_seen = 1;
      end
    end
    if (!b_valid || b_ready) begin
      if (writes.size() != 0 && writes[0].ready_at != 0 && writes[0].ready_at <= cycle &&
          (fixed_memory || chance(
              85
          ))) begin
        b_valid <= 1'b1;
        b.id <= '0;
        b.resp <= writes[0].error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else begin
        b_valid <= 1'b0;
      end
    end

    // Bus error interrupt: the first error while low is kept, a clear drops it
    if (error_seen && (!exp_irq || irq_clear)) begin
      exp_irq = 1;
      exp_irq_addr = error_addr;
    end else if (irq_clear) begin
      exp_irq = 0;
    end
    irq_clear <= random_clears && chance(3);
  endtask

  // ------------------------------------------------------------------------
  // What a hung test waits for, printed when a watchdog fires
  // ------------------------------------------------------------------------
  function automatic string requester_name(int index);
    case (index)
      RQ_LPX:  return "RQ_LPX (pre-pass mask)";
      RQ_LDX:  return "RQ_LDX (data-phase index)";
      RQ_LDW:  return "RQ_LDW (load write permission)";
      RQ_STD:  return "RQ_STD (store data)";
      default: return $sformatf("requester %0d", index);
    endcase
  endfunction

  task automatic report_waiting();
    $display(
        "WAITING at cycle %0d: program item %0d of %0d, presented %0d, trap hold %0b, killing %0b",
        cycle, next_insn, prog.size(), presented, trap_hold, killing);

    // Instructions still holding a slot
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (slot_valid[slot]) begin
        insn_t insn;
        string kind, pre_pass, waits;
        insn = prog[slot_insn[slot]];
        kind = insn.store ? "store" : "load";
        pre_pass = !insn.pp_seen ? "pending" : slot_fault[slot] ? "fault" : "clear";
        waits = insn.pp_seen ? "completion" : "pre-pass result";
        $display(
            "  slot %0d: insn %0d %s eew %0d evl %0d vstart %0d vm %0b base %h, pre-pass %s, moved %0b, waits for %s",
            slot, slot_insn[slot], kind, 8 << insn.eew, insn.evl, insn.vstart, insn.vm, insn.base,
            pre_pass, slot_moved[slot], waits);
        if (insn.mop != MOP_UNIT || insn.nf > 1)
          $display("    %s nf %0d sew %0d lmul code %0d stride %0d index eew %0d", insn.mop.name(),
                   insn.nf, 8 << insn.sew, insn.lmul, $signed(insn.stride), 8 << insn.index_eew);
      end
    end

    // Channels with a valid not taken or traffic owed
    if (disp_valid && !disp_ready) $display("  dispatch offered, not taken");
    if (tlb_req_valid && !tlb_req_ready) $display("  TLB request offered, not taken");
    if (tlb_queue.size() != 0) $display("  TLB: %0d responses owed", tlb_queue.size());
    if (kill_busy) $display("  kill_busy high");
    if (txn_valid && !txn_ready)
      $display("  run from the address unit offered, not taken (slot %0d)", txn.slot);
    foreach (rq_valid[index]) begin
      if (rq_valid[index] && !rq_ready[index]) begin
        $display("  %s: request of slot %0d offered, not taken", requester_name(index),
                 rq[index].slot);
      end
      if (rq_queue[index].size() != 0) begin
        $display("  %s: %0d requests held by the hazard check, oldest of slot %0d", requester_name(
                 index), rq_queue[index].size(), rq_queue[index][0].slot);
      end
      if (opnd_queue[index].size() != 0) begin
        $display("  %s: %0d operands not taken, ready %0b, oldest of slot %0d (valid %0b)",
                 requester_name(index), opnd_queue[index].size(), opnd_ready[index],
                 opnd_queue[index][0].data.slot, slot_valid[opnd_queue[index][0].data.slot]);
      end
    end
    if (wr_valid && !wr_ready) $display("  register file write offered, not taken");
    if (ar_valid && !ar_ready) $display("  AXI AR offered, not taken");
    if (aw_valid && !aw_ready) $display("  AXI AW offered, not taken");
    if (w_valid && !w_ready) $display("  AXI W offered, not taken");
    if (b_valid) $display("  AXI B offered, ready %0b", b_ready);
    foreach (reads[index]) begin
      $display("  AXI read id %0d addr %h: %0d of %0d beats sent", reads[index].req.id,
               reads[index].req.addr, reads[index].sent, int'(reads[index].req.len) + 1);
    end
    foreach (writes[index]) begin
      string due;
      due = writes[index].ready_at == 0 ? "not due" :
          $sformatf("due at cycle %0d", writes[index].ready_at);
      $display("  AXI write addr %h: %0d of %0d beats received, response %s",
               writes[index].req.addr, writes[index].received, int'(writes[index].req.len) + 1,
               due);
    end

    // Buffers inside the block
    $display("  address unit: instructions %b, translation buffer %0d used, idle %0b",
             u_addr.insn_valid_q, u_addr.tb_count, addr_idle);
    $display("  load side: entries %b, runs %0d, reorder buffer %0d used",
             u_data.u_load.lq_valid_q, u_data.u_load.run_count, u_data.u_load.u_read.rob_used_q);
    $display("  store side: entries %b, runs %0d, writes out %0d, data idle %0b",
             u_data.u_store.sq_valid_q, u_data.u_store.run_count, u_data.u_store.writes_out_q,
             data_idle);
    for (int index = 0; index < AXI_MAX_WRITES; index++) begin
      if (u_data.u_store.wb_valid_q[index] && u_data.u_store.burst_done_q[index]) begin
        $display("  completed store burst awaiting its response: page %h lines %0d to %0d",
                 u_data.u_store.burst_page_q[index], u_data.u_store.burst_first_q[index],
                 u_data.u_store.burst_last_q[index]);
      end
    end
    if (u_data.u_load.u_read.ar_active && !u_data.u_load.u_read.order_ok) begin
      $display("  load reads held behind an older store");
    end
  endtask

  task automatic watchdog(string reason);
    report_waiting();
    fail(reason);
  endtask

  // ------------------------------------------------------------------------
  // Checks of the interrupt against the expectation
  // ------------------------------------------------------------------------
  always @(negedge clk) begin
    if (rst_n && (irq !== exp_irq || (exp_irq && irq_addr !== PADDR_W'(exp_irq_addr)))) begin
      fail($sformatf(
           "bus error irq %0b addr %h, expected %0b %h", irq, irq_addr, exp_irq, exp_irq_addr));
    end
  end

  // ------------------------------------------------------------------------
  // Test bodies
  // ------------------------------------------------------------------------
  task automatic init_state();
    for (int index = 0; index < 2048; index++) begin
      vrf[index] = byte'(rnd(256));
    end
    if (index_fill >= 0) fill_index(index_fill);
    ref_vrf = vrf;
    ref_mem = mem;
  endtask

  task automatic wait_done(int unsigned limit);
    int unsigned start;
    start = cycle;
    while (!(next_insn >= prog.size() && presented < 0 && !any_slot_valid() && !killing &&
             kill_timer < 0 && addr_idle && data_idle && writes.size() == 0 && reads.size() == 0)) begin
      @(posedge clk);
      if (cycle - start > limit) watchdog("watchdog: program did not finish");
    end
    repeat (5) @(posedge clk);
  endtask

  task automatic check_results(int first_insn);
    for (int index = first_insn; index < prog.size(); index++) begin
      if (prog[index].dispatched && !prog[index].flushed) begin
        if (!prog[index].pp_seen) fail($sformatf("insn %0d has no pre-pass result", index));
        ref_execute(prog[index]);
      end
    end
    for (int index = 0; index < 2048; index++) begin
      if (vrf[index] !== ref_vrf[index]) begin
        fail($sformatf(
             "register byte %0d (v%0d) is %h, expected %h",
             index,
             index / 64,
             vrf[index],
             ref_vrf[index]
             ));
      end
    end
    foreach (ref_mem[addr]) begin
      if (mem_read(addr) !== ref_mem[addr]) begin
        fail($sformatf("memory byte %h is %h, expected %h", addr, mem_read(addr), ref_mem[addr]));
      end
    end
    foreach (mem[addr]) begin
      if (mem[addr] !== ref_read(addr)) begin
        fail($sformatf("memory byte %h written as %h, expected %h", addr, mem[addr], ref_read(addr)
             ));
      end
    end
  endtask

  task automatic run_program(int unsigned limit);
    int first;
    first = next_insn;
    init_state();
    wait_done(limit);
    check_results(first);
  endtask

  function automatic void add_random(int count, int window_pages);
    for (int index = 0; index < count; index++) prog.push_back(random_insn(window_pages));
  endfunction

  // Directed cases
  function automatic void add_eew_cases();
    for (int eew = 0; eew < 4; eew++) begin
      for (int masked = 0; masked < 2; masked++) begin
        int vlmax;
        vlmax = 512 >> eew;
        prog.push_back(make_insn(
                       1, OP_NORMAL, eew, 8, 8, Va4k + 64'(eew * 1024 + 8), vlmax, 0, !masked));
        prog.push_back(make_insn(
                       0, OP_NORMAL, eew, 8, 16, Va4k + 64'(eew * 1024 + 8), vlmax, 0, !masked));
        prog.push_back(
            make_insn(
            0, OP_NORMAL, eew, 1, 24 + eew, Va4k + 64'h3000 - 64'(4 << eew), 64 >> eew, 0, !masked
            ));
      end
    end
  endfunction

  function automatic void add_vstart_cases();
    for (int eew = 0; eew < 4; eew++) begin
      int vlmax;
      vlmax = 256 >> eew;
      prog.push_back(make_insn(
                     0, OP_NORMAL, eew, 4, 4, Va4k + 64'h0ff0 - 64'(vlmax), vlmax, vlmax / 3, 1));
      prog.push_back(make_insn(1, OP_NORMAL, eew, 4, 8, Va4k + 64'h2000, vlmax, vlmax - 1, 0));
      prog.push_back(make_insn(0, OP_NORMAL, eew, 4, 12, Va4k + 64'h4000, vlmax, vlmax, 1));
      prog.push_back(make_insn(0, OP_NORMAL, eew, 4, 16, Va4k + 64'h5000, vlmax, vlmax + 3, 0));
      prog.push_back(make_insn(0, OP_NORMAL, eew, 4, 20, Va4k + 64'h6000, 0, 0, 1));
    end
  endfunction

  function automatic void add_mask_cases();
    prog.push_back(make_insn(1, OP_MASK, 0, 1, 5, Va4k + 64'h1ffb, 64, 0, 1));
    prog.push_back(make_insn(0, OP_MASK, 0, 1, 6, Va4k + 64'h1ffb, 64, 0, 1));
    prog.push_back(make_insn(0, OP_MASK, 0, 1, 7, Va4k + 64'h3001, 1, 0, 1));
    prog.push_back(make_insn(0, OP_MASK, 0, 1, 9, Va4k + 64'h3101, 13, 5, 1));
    prog.push_back(make_insn(1, OP_MASK, 0, 1, 9, Va4k + 64'h3201, 33, 2, 1));
  endfunction

  function automatic void add_whole_cases();
    for (int regs = 1; regs <= 8; regs *= 2) begin
      prog.push_back(make_insn(
                     1, OP_WHOLE, 3, regs, regs, Va4k + 64'h1000 - 64'(regs * 16), regs * 8, 0, 1));
      prog.push_back(make_insn(
                     0,
                     OP_WHOLE,
                     0,
                     regs,
                     regs * 2 % 32 == 0 ? regs : regs * 2,
                     Va4k + 64'h1000 - 64'(regs * 16),
                     regs * 64,
                     0,
                     1
                     ));
      prog.push_back(make_insn(
                     0,
                     OP_WHOLE,
                     1,
                     regs,
                     24 - (24 % regs) + 0,
                     Va4k + 64'h5000 + 64'(regs * 2),
                     regs * 32,
                     regs * 5,
                     1
                     ));
    end
  endfunction

  // Unmapped neighbours: page 16 after the 4 KiB window and the third 2 MiB page
  function automatic void add_fault_cases();
    longint unsigned edge_4k, edge_2m;
    edge_4k = Va4k + 64'(Pages4k) * 4096;
    edge_2m = Va2m + 64'h40_0000;
    // First element faults
    prog.push_back(make_insn(0, OP_NORMAL, 3, 8, 8, edge_4k, 64, 0, 1));
    // Middle element
    prog.push_back(make_insn(0, OP_NORMAL, 2, 8, 8, edge_4k - 64'd200, 128, 0, 1));
    // Last element
    prog.push_back(make_insn(1, OP_NORMAL, 1, 8, 8, edge_4k - 64'd510, 256, 0, 1));
    // The same on the 2 MiB page edge
    prog.push_back(make_insn(1, OP_NORMAL, 3, 8, 16, edge_2m, 64, 0, 1));
    prog.push_back(make_insn(0, OP_NORMAL, 0, 8, 16, edge_2m - 64'd300, 512, 0, 1));
    prog.push_back(make_insn(0, OP_NORMAL, 3, 8, 24, edge_2m - 64'd504, 64, 0, 1));
    // Masked: the first active element is in the faulting page
    prog.push_back(make_insn(0, OP_NORMAL, 0, 8, 24, edge_4k - 64'd40, 512, 0, 0));
    // Access fault in the middle of the window
    prog.push_back(make_insn(1, OP_NORMAL, 3, 8, 8, Va4k + 64'h6f00, 64, 0, 1));
    prog.push_back(make_insn(0, OP_NORMAL, 3, 8, 8, Va4k + 64'h8000, 64, 0, 1));
  endfunction

  function automatic void add_ff_cases();
    longint unsigned edge_4k;
    edge_4k = Va4k + 64'(Pages4k) * 4096;
    // Element 0 faults and traps
    prog.push_back(make_insn(0, OP_FF, 3, 8, 8, edge_4k, 64, 0, 1));
    // Element 5 faults and trims vl
    prog.push_back(make_insn(0, OP_FF, 3, 8, 16, edge_4k - 64'd40, 64, 0, 1));
    // vstart 3 with element 3 unmapped trims vl to 3
    prog.push_back(make_insn(0, OP_FF, 3, 1, 24, edge_4k - 64'd24, 8, 3, 1));
    // Clean fault-only-first
    prog.push_back(make_insn(0, OP_FF, 1, 2, 26, Va4k + 64'h100, 64, 0, 0));
  endfunction

  function automatic void add_misaligned_cases();
    prog.push_back(make_insn(0, OP_NORMAL, 1, 1, 8, Va4k + 64'h101, 32, 0, 1));
    prog.push_back(make_insn(1, OP_NORMAL, 2, 2, 10, Va4k + 64'h202, 32, 0, 0));
    prog.push_back(make_insn(0, OP_NORMAL, 3, 4, 12, Va4k + 64'h304, 32, 7, 1));
    prog.push_back(make_insn(1, OP_WHOLE, 3, 2, 16, Va4k + 64'h404, 16, 0, 1));
    prog.push_back(make_insn(0, OP_FF, 3, 1, 20, Va4k + 64'h501, 8, 0, 1));
    prog.push_back(make_insn(0, OP_FF, 3, 1, 21, Va4k + 64'h601, 8, 2, 1));
    prog.push_back(make_insn(0, OP_NORMAL, 0, 1, 22, Va4k + 64'h701, 64, 0, 1));
  endfunction

  // ------------------------------------------------------------------------
  // Strided, indexed and segment accesses. v24 to v31 hold an index table
  // at one index EEW per program, so loads stay below v24 and off v0.
  // ------------------------------------------------------------------------
  int index_fill = -1;

  // Offsets are 64-byte slots, distinct over 512 elements; at 8 bits they
  // are 8-byte slots, distinct over 32
  function automatic void fill_index(int index_eew);
    int bytes;
    bytes = 1 << index_eew;
    for (int elem = 0; elem < 512 / bytes; elem++) begin
      longint unsigned value;
      value = index_eew == 0 ? 64'((elem * 37) % 32 * 8) : 64'((elem * 37) % 512 * 64);
      for (int part = 0; part < bytes; part++) vrf[24*64+elem*bytes+part] = value[8*part+:8];
    end
  endfunction

  function automatic int lmul_code_of(int eighths);
    case (eighths)
      1: return 5;
      2: return 6;
      4: return 7;
      8: return 0;
      16: return 1;
      32: return 2;
      default: return 3;
    endcase
  endfunction

  // eew is the data EEW, or the index EEW of an indexed access; sizes are
  // log2 of bytes, LMUL in eighths
  function automatic insn_t mode_insn(mop_e mop, bit store, int eew, int sew, int lmul8,
                                      int nf, int evl, int vstart, bit vm, int vd,
                                      longint unsigned base, longint unsigned stride, bit ff);
    insn_t insn;
    bit indexed;
    indexed = mop == MOP_INDEX_U || mop == MOP_INDEX_O;
    insn = blank_insn();
    insn.store = store;
    insn.kind = ff ? OP_FF : OP_NORMAL;
    insn.mop = mop;
    insn.nf = nf;
    insn.sew = sew;
    insn.lmul = lmul_code_of(lmul8);
    insn.eew = indexed ? sew : eew;
    insn.emul8 = indexed ? lmul8 : (lmul8 << eew) >> sew;
    insn.index_eew = indexed ? eew : 0;
    insn.index_emul8 = indexed ? (lmul8 << eew) >> sew : 8;
    insn.regs = insn.emul8 < 8 ? 1 : insn.emul8 / 8;
    insn.vs2 = indexed ? 24 : 0;
    insn.stride = stride;
    insn.evl = evl;
    insn.vstart = vstart;
    insn.vm = vm;
    insn.vd = vd;
    insn.base = base;
    return insn;
  endfunction

  // kind 0 strided, 1 indexed, 2 unit-stride segment, -1 any
  function automatic insn_t random_mode_insn(int kind, int index_eew);
    mop_e mop;
    bit store, indexed, ff;
    int eew, sew, lmul8, nf, emul8, index_emul8, regs, vlmax, evl, bytes, vd, tries;
    longint unsigned base, stride;
    if (kind < 0) kind = rnd(3);
    mop = kind == 0 ? MOP_STRIDED : kind == 1 ? (chance(50) ? MOP_INDEX_O : MOP_INDEX_U) : MOP_UNIT;
    indexed = kind == 1;
    store = chance(45);
    tries = 0;
    do begin
      tries++;
      nf = kind == 2 ? 2 + rnd(7) : chance(50) ? 1 : 2 + rnd(7);
      sew = rnd(4);
      lmul8 = 1 << rnd(7);
      eew = indexed ? index_eew : rnd(4);
      emul8 = indexed ? lmul8 : (lmul8 << eew) >> sew;
      index_emul8 = (lmul8 << eew) >> sew;
      regs = emul8 < 8 ? 1 : emul8 / 8;
    end while (tries < 200 && !((1 << sew) <= lmul8 && emul8 >= 1 && emul8 <= 64 &&
                                  ((lmul8 << eew) % (1 << sew)) == 0 && nf * regs <= 8 &&
                                  (!indexed || (index_emul8 >= 1 && index_emul8 <= 64))));
    vlmax = (lmul8 * 8) >> sew;
    evl = chance(30) ? vlmax : rnd(vlmax + 1);
    bytes = 1 << (indexed ? sew : eew);
    vd = regs * (1 + rnd((24 - nf * regs) / regs));
    base = Va4k + (64'(rnd(8 * 4096)) & ~64'(bytes - 1));
    if (chance(4)) base += 64'(1 + rnd(7));

    // Stores keep their segments apart, since their order is not defined
    case (rnd(6))
      0: stride = store ? 64'(nf * bytes) : 64'd0;
      1: stride = 64'(nf * bytes * (1 + rnd(8)));
      2: stride = -64'(nf * bytes * (1 + rnd(8)));
      3: stride = 64'(4096 + nf * bytes);
      4: stride = 64'(bytes * (1 + rnd(3)) + 1);
      default: stride = 64'(64 * (1 + rnd(16)));
    endcase
    if (store && $signed(stride) > -longint'(nf * bytes) && $signed(stride) < longint'(nf * bytes))
      stride = 64'(nf * bytes);
    if (indexed && store && mop == MOP_INDEX_U && index_eew == 0 && (nf * bytes > 8 || evl > 32))
      mop = MOP_INDEX_O;
    ff = kind == 2 && !store && chance(25);
    return mode_insn(mop, store, eew, sew, lmul8, nf, evl, chance(15) ? rnd(evl + 2) : 0,
                     chance(60), vd, base, kind == 0 ? stride : 64'd0, ff);
  endfunction

  // Faults at chosen elements and fields, against the unmapped page after
  // the window and the access-fault page 7
  function automatic void add_mode_fault_cases();
    longint unsigned edge_4k;
    edge_4k = Va4k + 64'(Pages4k) * 4096;
    // vlse32, stride 1 KiB: element 5
    prog.push_back(mode_insn(MOP_STRIDED, 0, 2, 2, 8, 1, 16, 0, 1, 8, edge_4k - 5 * 1024, 1024, 0));
    prog.push_back(mode_insn(MOP_STRIDED, 1, 2, 2, 8, 1, 16, 0, 1, 8, edge_4k - 5 * 1024, 1024, 0));
    // vlsseg4e16, stride 40: element 7, field 2
    prog.push_back(mode_insn(MOP_STRIDED, 0, 1, 1, 8, 4, 16, 0, 1, 8, edge_4k - 284, 40, 0));
    prog.push_back(mode_insn(MOP_STRIDED, 1, 1, 1, 8, 4, 16, 2, 0, 8, edge_4k - 284, 40, 0));
    // vlseg8e64: element 3, field 3; the same on the access-fault page
    prog.push_back(mode_insn(MOP_UNIT, 0, 3, 3, 8, 8, 8, 0, 1, 8, edge_4k - 216, 0, 0));
    prog.push_back(mode_insn(MOP_UNIT, 1, 3, 3, 8, 8, 8, 1, 1, 8, Va4k + 64'h7000 - 216, 0, 0));
    // Fault-only-first: element 0 traps, element 5 trims, vstart 3 trims at 3
    prog.push_back(mode_insn(MOP_UNIT, 0, 1, 1, 8, 4, 16, 0, 1, 8, edge_4k - 2, 0, 1));
    prog.push_back(mode_insn(MOP_UNIT, 0, 1, 1, 8, 4, 16, 0, 1, 12, edge_4k - 46, 0, 1));
    prog.push_back(mode_insn(MOP_UNIT, 0, 1, 1, 8, 4, 16, 3, 1, 16, edge_4k - 24, 0, 1));
    // Misaligned: element 1 of a strided segment, field 0 of a segment store
    prog.push_back(mode_insn(MOP_STRIDED, 0, 2, 2, 8, 2, 8, 0, 1, 8, Va4k + 64'h100, 6, 0));
    prog.push_back(mode_insn(MOP_UNIT, 1, 2, 2, 8, 3, 8, 0, 1, 8, Va4k + 64'h102, 0, 0));
    // Indexed at 64 bits from page 9: the first offset of 7 pages or more is element 13
    prog.push_back(mode_insn(MOP_INDEX_U, 0, 3, 3, 64, 1, 64, 0, 1, 8, Va4k + 9 * 4096, 0, 0));
    prog.push_back(mode_insn(MOP_INDEX_O, 1, 3, 2, 32, 2, 64, 0, 0, 8, Va4k + 9 * 4096, 0, 0));
    prog.push_back(mode_insn(MOP_INDEX_O, 0, 3, 0, 8, 8, 64, 0, 1, 8, Va4k + 9 * 4096 - 8, 0, 0));
  endfunction

  task automatic run_test();
    int unsigned limit;
    limit = 200000;
    setup_pages();
    case (test_name)
      "random": add_random(300, 6);
      "eew": add_eew_cases();
      "masked": begin
        for (int index = 0; index < 150; index++) begin
          insn_t insn;
          insn = random_insn(4);
          if (insn.kind == OP_NORMAL || insn.kind == OP_FF) insn.vm = 0;
          prog.push_back(insn);
        end
      end
      "vstart": begin
        add_vstart_cases();
        for (int index = 0; index < 100; index++) begin
          insn_t insn;
          insn = random_insn(4);
          insn.vstart = rnd(insn.evl + 1);
          prog.push_back(insn);
        end
      end
      "mask_ls": begin
        add_mask_cases();
        for (int index = 0; index < 60; index++) begin
          insn_t insn;
          insn = random_insn(2);
          if (insn.kind != OP_MASK) begin
            insn.kind = OP_MASK;
            insn.eew = 0;
            insn.regs = 1;
            insn.vm = 1;
            insn.evl = (rnd(513) + 7) / 8;
            insn.vstart = chance(20) ? rnd(insn.evl + 1) : 0;
          end
          prog.push_back(insn);
        end
      end
      "whole": begin
        add_whole_cases();
        for (int index = 0; index < 60; index++) begin
          insn_t insn;
          insn = random_insn(4);
          insn.kind = OP_WHOLE;
          insn.vm = 1;
          insn.evl = (insn.regs * 64) >> insn.eew;
          prog.push_back(insn);
        end
      end
      "ff": add_ff_cases();
      "page_fault": begin
        // Page 7 gives an access fault
        map4k[(Va4k>>12)+7] = '{map4k[(Va4k>>12)+7].ppn, TLB_ACCESS_FAULT};
        map4k[(Va4k>>12)+8] = '{map4k[(Va4k>>12)+8].ppn, TLB_ACCESS_FAULT};
        add_fault_cases();
      end
      "misaligned": add_misaligned_cases();
      "alias": begin
        // Pages 2 and 9 share one frame
        map4k[(Va4k>>12)+9] = map4k[(Va4k>>12)+2];
        prog.push_back(make_insn(1, OP_NORMAL, 3, 8, 8, Va4k + 64'h2100, 64, 0, 1));
        prog.push_back(make_insn(0, OP_NORMAL, 3, 8, 16, Va4k + 64'h9100, 64, 0, 1));
        prog.push_back(make_insn(0, OP_NORMAL, 0, 8, 24, Va4k + 64'h9080, 256, 0, 1));
        prog.push_back(make_insn(1, OP_NORMAL, 1, 4, 4, Va4k + 64'h2080, 128, 0, 1));
        prog.push_back(make_insn(0, OP_NORMAL, 2, 2, 2, Va4k + 64'h90c0, 32, 0, 1));
        for (int index = 0; index < 80; index++) begin
          insn_t insn;
          insn = random_insn(1);
          insn.base = insn.base + (chance(50) ? 64'h2000 : 64'h9000);
          prog.push_back(insn);
        end
      end
      "order": begin
        // Long loads fill the reorder buffer, then a load and a store meet on one range
        mem_lat_min = 150;
        mem_lat_max = 200;
        for (int index = 0; index < 4; index++) begin
          prog.push_back(
              make_insn(
              0, OP_NORMAL, 3, 8, 8 * (index % 3 + 1), Va4k + 64'h4000 + 64'(index * 512), 64, 0, 1
              ));
        end
        prog.push_back(make_insn(0, OP_NORMAL, 3, 8, 8, Va4k + 64'h1000, 64, 0, 1));
        prog.push_back(make_insn(1, OP_NORMAL, 3, 8, 24, Va4k + 64'h1000, 64, 0, 1));
        prog.push_back(make_insn(1, OP_NORMAL, 0, 8, 16, Va4k + 64'h1100, 512, 0, 1));
        prog.push_back(make_insn(0, OP_NORMAL, 1, 4, 4, Va4k + 64'h1000, 128, 0, 1));
        add_random(100, 1);
      end
      "drain": begin
        // Slow write responses: a store completes and its slot is reused long
        // before its response, and a younger overlapping load must still wait
        b_extra = 150;
        mem_lat_min = 20;
        mem_lat_max = 40;
        for (int index = 0; index < 12; index++) begin
          longint unsigned base;
          int eew;
          base = Va4k + 64'h3000 + 64'(rnd(8) * 64);
          eew  = rnd(4);
          prog.push_back(make_insn(1, OP_NORMAL, 3, 1, 8, base, 8, 0, 1));
          for (int filler = 0; filler < 6; filler++) begin
            prog.push_back(make_insn(
                           chance(
                               30
                           ),
                           OP_NORMAL,
                           0,
                           1,
                           16 + filler,
                           Va4k + 64'h6000 + 64'(filler * 64),
                           32,
                           0,
                           1
                           ));
          end
          prog.push_back(make_insn(
                         0, OP_NORMAL, eew, 1, 4, base + 64'(rnd(64 >> eew) << eew), 16 >> eew, 0, 1
                         ));
        end
        add_random(150, 1);
      end
      "flush_busy": begin
        // Frequent kills while slow translations hold the commit pointer in its
        // data phase and the register file is slow to take requests
        random_kills = 1;
        kill_permille = 20;
        rq_ready_percent = 15;
        tlb_lat_max = 60;
        for (int index = 0; index < 300; index++) begin
          insn_t insn;
          insn = random_insn(4);
          if (chance(50)) begin
            insn.base = Va4k + 64'((1 + rnd(3)) * 4096) - 64'((insn.evl << insn.eew) / 2);
            insn.base = insn.base & ~64'((1 << insn.eew) - 1);
          end
          prog.push_back(insn);
        end
      end
      "bus_error": begin
        err_percent   = 10;
        random_clears = 1;
        add_random(150, 6);
      end
      "flush": begin
        random_kills = 1;
        add_random(300, 4);
        prog[50].base  = Va4k + 64'(Pages4k) * 4096 - 64'd8;
        prog[120].base = Va4k + 64'(Pages4k) * 4096 - 64'd24;
      end
      "reset": begin
        add_random(80, 4);
        fork
          begin
            repeat (400 + rnd(600)) @(posedge clk);
            #1 rst_n = 1'b0;
          end
        join_none
        init_state();
        while (rst_n) begin
          @(posedge clk);
          if (cycle > limit) watchdog("watchdog before reset");
        end
        repeat (3) @(posedge clk);
        reset_models();
        // Continue from the image the block left behind
        prog.delete();
        next_insn = 0;
        add_random(120, 4);
        // Present an access for the first cycle after reset
        release_dispatch = 1;
        @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        wait_reset_program(limit);
        return;
      end
      "reset_page": begin
        // The first access after a reset lands on the page of the translation
        // entry the block wrote before it, which holds that stale address
        insn_t insn;
        insn = make_insn(0, OP_NORMAL, 3, 1, 8, Va4k + 64'h3040, 8, 0, 1);
        prog.push_back(insn);
        run_program(20000);

        @(posedge clk);
        #1 rst_n = 1'b0;
        repeat (3) @(posedge clk);
        reset_models();
        prog.delete();
        next_insn = 0;
        prog.push_back(insn);
        release_dispatch = 1;
        @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        wait_reset_program(20000);
        return;
      end
      "reset_page0": begin
        // The first access after a reset is on virtual page 0, which a page
        // register cleared by the reset must not appear to hold already
        insn_t insn;
        map4k[0] = '{64'h80123, TLB_OK};
        insn = make_insn(0, OP_NORMAL, 3, 1, 8, 64'h40, 8, 0, 1);
        @(posedge clk);
        #1 rst_n = 1'b0;
        repeat (3) @(posedge clk);
        reset_models();
        prog.delete();
        next_insn = 0;
        prog.push_back(insn);
        release_dispatch = 1;
        @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
        wait_reset_program(20000);
        return;
      end
      "strided": begin
        for (int index = 0; index < 200; index++) prog.push_back(random_mode_insn(0, 0));
      end
      "indexed": begin
        for (int index_eew = 0; index_eew < 4; index_eew++) begin
          index_fill = index_eew;
          for (int index = 0; index < 25; index++) prog.push_back(random_mode_insn(1, index_eew));
          if (index_eew < 3) run_program(limit);
        end
      end
      "segment": begin
        index_fill = rnd(4);
        for (int index = 0; index < 200; index++) begin
          insn_t insn;
          insn = random_mode_insn(rnd(3), index_fill);
          if (insn.nf == 1 && chance(80)) insn = random_mode_insn(2, index_fill);
          prog.push_back(insn);
        end
      end
      "modes_basic": begin
        // One small access of each kind per program, so a hang names its kind
        index_fill = 3;
        prog.push_back(mode_insn(MOP_STRIDED, 0, 2, 2, 8, 1, 16, 0, 1, 8, Va4k + 64'h100, 24, 0));
        run_program(20000);
        prog.push_back(mode_insn(MOP_STRIDED, 1, 2, 2, 8, 1, 16, 0, 1, 8, Va4k + 64'h1100, -8, 0));
        run_program(20000);
        prog.push_back(mode_insn(MOP_STRIDED, 0, 2, 2, 8, 1, 16, 0, 0, 8, Va4k + 64'h100, 24, 0));
        run_program(20000);
        prog.push_back(mode_insn(MOP_STRIDED, 1, 2, 2, 8, 1, 16, 0, 0, 8, Va4k + 64'h1100, 8, 0));
        run_program(20000);
        prog.push_back(mode_insn(MOP_UNIT, 0, 1, 1, 8, 3, 32, 0, 1, 8, Va4k + 64'h200, 0, 0));
        run_program(20000);
        prog.push_back(mode_insn(MOP_UNIT, 1, 1, 1, 8, 3, 32, 0, 1, 8, Va4k + 64'h2200, 0, 0));
        run_program(20000);
        prog.push_back(mode_insn(MOP_STRIDED, 0, 0, 0, 8, 2, 64, 0, 1, 8, Va4k + 64'h300, 5, 0));
        run_program(20000);
        prog.push_back(mode_insn(MOP_INDEX_U, 0, 3, 3, 8, 1, 8, 0, 1, 8, Va4k, 0, 0));
        run_program(20000);
        prog.push_back(mode_insn(MOP_INDEX_O, 0, 3, 3, 8, 1, 8, 0, 1, 8, Va4k, 0, 0));
        run_program(20000);
        prog.push_back(mode_insn(MOP_INDEX_U, 1, 3, 3, 8, 1, 8, 0, 1, 8, Va4k + 64'h8000, 0, 0));
        run_program(20000);
        prog.push_back(mode_insn(MOP_UNIT, 0, 3, 3, 8, 8, 8, 0, 1, 8, Va4k + 64'h400, 0, 1));
      end
      "modes_one": begin
        // One access from plusargs, to replay a case alone
        int mop_code, store, eew, sew, lmul8, nf, evl, vstart, vm, vd, ff;
        longint unsigned base, stride;
        mop_code = 2;
        store = 0;
        eew = 2;
        sew = 2;
        lmul8 = 8;
        nf = 1;
        evl = 8;
        vstart = 0;
        vm = 1;
        vd = 8;
        ff = 0;
        base = Va4k;
        stride = 8;
        void'($value$plusargs("mop=%d", mop_code));
        void'($value$plusargs("store=%d", store));
        void'($value$plusargs("eew=%d", eew));
        void'($value$plusargs("sew=%d", sew));
        void'($value$plusargs("lmul8=%d", lmul8));
        void'($value$plusargs("nf=%d", nf));
        void'($value$plusargs("evl=%d", evl));
        void'($value$plusargs("vstart=%d", vstart));
        void'($value$plusargs("vm=%d", vm));
        void'($value$plusargs("vd=%d", vd));
        void'($value$plusargs("ff=%d", ff));
        void'($value$plusargs("base=%h", base));
        void'($value$plusargs("stride=%d", stride));
        void'($value$plusargs("index_eew=%d", index_fill));
        prog.push_back(mode_insn(mop_e'(mop_code), store, eew, sew, lmul8, nf, evl, vstart, vm, vd,
                                 base, stride, ff));
      end
      "modes_fault": begin
        map4k[(Va4k>>12)+7] = '{map4k[(Va4k>>12)+7].ppn, TLB_ACCESS_FAULT};
        index_fill = 3;
        add_mode_fault_cases();
      end
      "modes_random": begin
        // Kills, backpressure and faults over every kind mixed with unit-stride
        random_kills = 1;
        ready_percent = 60;
        rq_ready_percent = 60;
        map4k[(Va4k>>12)+11] = '{map4k[(Va4k>>12)+11].ppn, TLB_ACCESS_FAULT};
        index_fill = rnd(4);
        for (int index = 0; index < 300; index++) begin
          if (chance(25)) begin
            insn_t insn;
            insn = random_insn(6);
            if (!insn.store && insn.vd + insn.regs > 24) insn.vd = insn.regs * rnd(24 / insn.regs);
            if (!insn.store && insn.vd == 0) insn.vd = insn.regs;
            prog.push_back(insn);
          end else begin
            prog.push_back(random_mode_insn(-1, index_fill));
          end
        end
      end
      "bandwidth": begin
        run_bandwidth();
        return;
      end
      "rate": begin
        run_rate();
        return;
      end
      "segment_beats": begin
        run_segment_beats();
        return;
      end
      "segment_layout": begin
        run_segment_layout();
        return;
      end
      "bandwidth_frames": begin
        run_bandwidth_frames();
        return;
      end
      "order_frames": begin
        run_order_frames();
        return;
      end
      "segment_first_burst": begin
        run_segment_first_burst();
        return;
      end
      "masked_skip": begin
        run_masked_skip();
        return;
      end
      default: fail({"unknown test ", test_name});
    endcase
    if ($test$plusargs("show_prog")) begin
      foreach (prog[index]) begin
        $display("insn %0d: %s eew %0d evl %0d vstart %0d vm %0b vd %0d base %h %s nf %0d sew %0d lmul code %0d stride %0d index eew %0d ff %0b",
                 index, prog[index].store ? "store" : "load", 8 << prog[index].eew,
                 prog[index].evl, prog[index].vstart, prog[index].vm, prog[index].vd,
                 prog[index].base, prog[index].mop.name(), prog[index].nf,
                 8 << prog[index].sew, prog[index].lmul, $signed(prog[index].stride),
                 8 << prog[index].index_eew, prog[index].kind == OP_FF);
      end
    end
    run_program(limit);
  endtask

  task automatic wait_reset_program(int unsigned limit);
    ref_vrf = vrf;
    ref_mem = mem;
    wait_done(limit);
    check_results(0);
  endtask

  // Copy kernel: vle64/vse64 at LMUL 8 against a fixed 40-cycle memory
  task automatic run_bandwidth();
    int unsigned iterations, start, read_window, write_window, target_pct;
    real read_rate, write_rate;
    iterations = 64;
    if (!$value$plusargs("bw_target_pct=%d", target_pct)) target_pct = 80;
    fixed_memory = 1;
    ready_percent = 100;
    rq_ready_percent = 100;
    dispatch_percent = 100;
    vrf_lat_max = 0;
    tlb_lat_max = 2;
    map2m[Va2m>>21] = '{Pa2m >> 12, TLB_OK};
    for (int index = 0; index < int'(iterations); index++) begin
      int vd;
      vd = 8 * (1 + index % 3);
      prog.push_back(make_insn(0, OP_NORMAL, 3, 8, vd, Va2m + 64'(index * 512), 64, 0, 1));
      prog.push_back(make_insn(
                     1, OP_NORMAL, 3, 8, vd, Va2m + 64'h10_0000 + 64'(index * 512), 64, 0, 1));
    end
    start = cycle;
    run_program(100000);
    read_window = last_r_cycle - first_ar_cycle + 1;
    write_window = last_w_cycle - first_aw_cycle + 1;
    read_rate = real'(r_beats) * 32.0 / real'(read_window);
    write_rate = real'(w_beats) * 32.0 / real'(write_window);
    $display(
        "copy bandwidth: read %0.2f B/cycle (%0.1f%%), write %0.2f B/cycle (%0.1f%%), %0d cycles",
        read_rate, read_rate * 100.0 / 32.0, write_rate, write_rate * 100.0 / 32.0, cycle - start);
    $display("slots busy %0.2f on average, load life %0d, store life %0d cycles",
             real'(slot_busy_sum) / real'(cycle - start), life_sum[0] / life_count[0],
             life_sum[1] / life_count[1]);
    if (r_beats != iterations * 16 || w_beats != iterations * 16) begin
      fail($sformatf(
           "copy moved %0d read and %0d write beats, expected %0d each",
           r_beats,
           w_beats,
           iterations * 16
           ));
    end
    if (read_rate < real'(target_pct) * 0.32 || write_rate < real'(target_pct) * 0.32) begin
      fail($sformatf("copy bandwidth below %0d%% of 32 bytes per cycle", target_pct));
    end
  endtask

  // Element requests per open cycle of strided and indexed accesses against
  // a fixed 20-cycle memory, one instruction at a time
  task automatic rate_case(insn_t insn, string name, inout bit missed);
    int unsigned count, window;
    real rate;
    ar_count = 0;
    aw_count = 0;
    prog.push_back(insn);
    run_program(20000);
    count = insn.store ? aw_count : ar_count;
    window = insn.store ? aw_open_at_last : ar_open_at_last;
    rate = count != 0 ? real'(count) / real'(window) : 0.0;
    $display("rate %s: %0.2f requests per open cycle (%0d in %0d), target 1.00", name, rate, count,
             window);
    if (count != insn.evl || rate < 1.0) missed = 1;
  endtask

  task automatic run_rate();
    bit missed;
    missed = 0;
    fixed_memory = 1;
    fixed_latency = 20;
    ready_percent = 100;
    rq_ready_percent = 100;
    dispatch_percent = 100;
    vrf_lat_max = 2;
    tlb_lat_max = 0;
    index_fill = 3;
    rate_case(mode_insn(MOP_STRIDED, 0, 3, 3, 64, 1, 64, 0, 1, 8, Va4k + 64'h1000, 64, 0), "vlse64",
              missed);
    rate_case(mode_insn(MOP_INDEX_U, 0, 3, 3, 64, 1, 64, 0, 1, 8, Va4k, 0, 0), "vluxei64", missed);
    rate_case(mode_insn(MOP_STRIDED, 1, 3, 3, 64, 1, 64, 0, 1, 8, Va4k + 64'h3000, 64, 0), "vsse64",
              missed);
    rate_case(mode_insn(MOP_INDEX_U, 1, 3, 3, 64, 1, 64, 0, 1, 8, Va4k, 0, 0), "vsuxei64", missed);
    rate_case(mode_insn(MOP_STRIDED, 0, 1, 1, 16, 1, 256, 0, 1, 8, Va4k + 64'h5000, -34, 0),
              "vlse16", missed);
    if (missed) fail("strided or indexed requests below one per cycle");
  endtask

  // Unit-stride segment accesses should move whole lines: a store one W beat
  // per 32-byte line and a load one register write per group
  task automatic segment_case(insn_t insn, string name, int unsigned lines,
                              int unsigned groups, inout bit missed);
    w_beats  = 0;
    aw_count = 0;
    r_beats  = 0;
    wr_count = 0;
    prog.push_back(insn);
    run_program(20000);
    if (insn.store) begin
      $display("segment %s: %0d W beats in %0d bursts for %0d lines", name, w_beats, aw_count,
               lines);
      if (w_beats != lines) missed = 1;
    end else begin
      $display("segment %s: %0d register writes for %0d groups, %0d R beats for %0d lines", name,
               wr_count, groups, r_beats, lines);
      if (wr_count != groups || r_beats != lines) missed = 1;
    end
  endtask

  task automatic run_segment_beats();
    bit missed;
    missed = 0;
    fixed_memory = 1;
    fixed_latency = 20;
    ready_percent = 100;
    rq_ready_percent = 100;
    dispatch_percent = 100;
    tlb_lat_max = 0;
    segment_case(mode_insn(MOP_UNIT, 1, 2, 2, 8, 4, 16, 0, 1, 8, Va4k + 64'h2000, 0, 0),
                 "vsseg4e32", 8, 8, missed);
    segment_case(mode_insn(MOP_UNIT, 0, 2, 2, 8, 4, 16, 0, 1, 16, Va4k + 64'h2000, 0, 0),
                 "vlseg4e32", 8, 8, missed);
    segment_case(mode_insn(MOP_UNIT, 1, 0, 0, 8, 2, 64, 0, 1, 8, Va4k + 64'h2400, 0, 0),
                 "vsseg2e8", 4, 4, missed);
    segment_case(mode_insn(MOP_UNIT, 0, 0, 0, 8, 2, 64, 0, 1, 16, Va4k + 64'h2400, 0, 0),
                 "vlseg2e8", 4, 4, missed);
    if (missed) fail("unit-stride segment accesses move less than a whole line per beat");
  endtask

  // Beats, bursts and register writes of unit-stride segment accesses at
  // every field count and EEW, against the layout of the specification: the
  // access covers nf x EEW/8 bytes per segment from the base, a read or write
  // beat for each 32-byte line in it, the bursts of a unit-stride access of
  // the same bytes (16 beats at most, none across 4 KiB), and for a load one
  // register write for each group of each field that holds an element.
  typedef struct {
    int unsigned lines;
    int unsigned bursts;
    int unsigned groups;
  } layout_t;

  function automatic layout_t segment_layout(insn_t insn);
    layout_t result;
    longint unsigned low, high, page, chunk_end, line_low, line_high;
    int bytes, group_low, group_high;
    bytes = 1 << insn.eew;
    low = insn.base + 64'(insn.vstart * insn.nf * bytes);
    high = insn.base + 64'(insn.evl * insn.nf * bytes);
    result.lines = 0;
    result.bursts = 0;
    result.groups = 0;
    page = low;
    while (page < high) begin
      chunk_end = ((page >> 12) + 1) << 12;
      if (chunk_end > high) chunk_end = high;
      line_low = page >> 5;
      line_high = (chunk_end - 1) >> 5;
      result.lines += int'(line_high - line_low + 1);
      result.bursts += int'((line_high - line_low + 16) / 16);
      page = chunk_end;
    end
    if (insn.evl > insn.vstart) begin
      group_low = (insn.vstart * bytes) / 32;
      group_high = (insn.evl * bytes - 1) / 32;
      result.groups = insn.nf * (group_high - group_low + 1);
    end
    return result;
  endfunction

  task automatic layout_case(insn_t insn, inout int unsigned missed);
    layout_t expected;
    int unsigned beats, bursts;
    expected = segment_layout(insn);
    w_beats  = 0;
    aw_count = 0;
    r_beats  = 0;
    ar_count = 0;
    wr_count = 0;
    prog.push_back(insn);
    run_program(20000);
    beats  = insn.store ? w_beats : r_beats;
    bursts = insn.store ? aw_count : ar_count;
    if (beats != expected.lines || bursts != expected.bursts ||
        (!insn.store && wr_count != expected.groups)) begin
      missed++;
      $display("segment %s nf %0d eew %0d vl %0d vstart %0d base %h: %0d beats in %0d bursts, %0d register writes; expected %0d in %0d, %0d",
               insn.store ? "store" : "load", insn.nf, 8 << insn.eew, insn.evl, insn.vstart,
               insn.base, beats, bursts, wr_count, expected.lines, expected.bursts,
               insn.store ? 0 : expected.groups);
    end
  endtask

  task automatic run_segment_layout();
    int unsigned missed, cases;
    missed = 0;
    cases = 0;
    fixed_memory = 1;
    fixed_latency = 20;
    ready_percent = 100;
    rq_ready_percent = 100;
    dispatch_percent = 100;
    tlb_lat_max = 0;
    for (int nf = 2; nf <= 8; nf++) begin
      for (int eew = 0; eew < 4; eew++) begin
        for (int store = 1; store >= 0; store--) begin
          int bytes, vlmax, emul_regs, lmul8, vd;
          longint unsigned page_edge;
          bytes = 1 << eew;
          // EMUL 2 where the fields fit, so a field spans four groups
          emul_regs = nf <= 4 ? 2 : 1;
          lmul8 = 8 * emul_regs;
          vlmax = (64 * emul_regs) / bytes;
          vd = 8;
          // Whole register groups from a line-aligned base
          layout_case(mode_insn(MOP_UNIT, store, eew, eew, lmul8, nf, vlmax, 0, 1, vd,
                                Va4k + 64'h2000, 0, 0), missed);
          // Resumed mid-group and cut short, from a base off its line
          layout_case(mode_insn(MOP_UNIT, store, eew, eew, lmul8, nf, vlmax - 3, 5, 1, vd,
                                Va4k + 64'h5000 + 64'(8 * bytes), 0, 0), missed);
          // Across a page boundary that falls after field 0 of a segment
          page_edge = Va4k + 64'h9000 - 64'((vlmax / 2) * nf * bytes + bytes);
          layout_case(mode_insn(MOP_UNIT, store, eew, eew, lmul8, nf, vlmax, 0, 1, vd, page_edge, 0, 0),
                      missed);
          // Resumed, with the page boundary after field 1 of the first segment,
          // so the first run stores or loads only a part of one segment
          page_edge = Va4k + 64'hb000 - 64'(3 * nf * bytes + bytes * 2);
          layout_case(mode_insn(MOP_UNIT, store, eew, eew, lmul8, nf, vlmax, 3, 1, vd, page_edge, 0,
                                0), missed);
          cases += 4;
        end
      end
    end
    $display("segment layout: %0d of %0d cases off the layout", missed, cases);
    if (missed != 0) fail("unit-stride segment beats, bursts or register writes off the layout");
  endtask

  // Copy bandwidth and load ordering on 4 KiB frames of our own choosing.
  // Source and destination pages are interleaved frame by frame, or scattered
  // over the whole physical space, and the rate is taken over the middle 80
  // percent of the beats of each channel.
  localparam longint unsigned VaFrames = 64'h0000_0000_6000_0000;
  localparam longint unsigned FrameBase = 64'h9_0000;

  bit frame_log = 0;
  int unsigned r_beat_cycles[$], w_beat_cycles[$];
  int unsigned ar_cycle_of[longint unsigned];
  longint unsigned aw_order[$];
  int unsigned b_cycle_of[longint unsigned];

  always @(posedge clk) begin
    if (frame_log && rst_n) begin
      if (r_valid && r_ready) r_beat_cycles.push_back(cycle);
      if (w_valid && w_ready) w_beat_cycles.push_back(cycle);
      if (ar_valid && ar_ready && !ar_cycle_of.exists(ar.addr)) ar_cycle_of[ar.addr] = cycle;
      if (aw_valid && aw_ready) aw_order.push_back(aw.addr);
      if (b_valid && b_ready) b_cycle_of[aw_order.pop_front()] = cycle;
    end
  end

  function automatic real middle_rate(int unsigned beat_cycles[$]);
    int unsigned low, high;
    if (beat_cycles.size() < 20) return 0.0;
    low  = beat_cycles.size() / 10;
    high = beat_cycles.size() - 1 - beat_cycles.size() / 10;
    return 100.0 * real'(high - low) / real'(beat_cycles[high] - beat_cycles[low]);
  endfunction

  function automatic longint unsigned random_frame();
    return (64'(rnd(32'h1000_0000)) << 8 | 64'(rnd(256))) & 64'hf_ffff_ffff;
  endfunction

  // vle64/vse64 at LMUL 8 against a fixed 40-cycle memory
  task automatic run_bandwidth_frames();
    int unsigned iterations, target_pct, offset, pages;
    string placement;
    real read_pct, write_pct;
    longint unsigned used[longint unsigned];
    iterations = 64;
    pages = iterations * 512 / 4096 + 1;
    if (!$value$plusargs("bw_target_pct=%d", target_pct)) target_pct = 80;
    if (!$value$plusargs("bw_offset=%d", offset)) offset = 0;
    if (!$value$plusargs("frames=%s", placement)) placement = "interleaved";
    fixed_memory = 1;
    ready_percent = 100;
    rq_ready_percent = 100;
    dispatch_percent = 100;
    vrf_lat_max = 0;
    tlb_lat_max = 0;

    for (int page = 0; page < int'(pages); page++) begin
      longint unsigned source, destination;
      if (placement == "interleaved") begin
        source = FrameBase + 64'(2 * page);
        destination = source + 1;
      end else if (placement == "scattered") begin
        do source = random_frame(); while (used.exists(source));
        used[source] = 1;
        do destination = random_frame(); while (used.exists(destination));
        used[destination] = 1;
      end else begin
        fail({"unknown frame placement ", placement});
      end
      map4k[(VaFrames>>12)+page] = '{source, TLB_OK};
      map4k[(VaFrames>>12)+64'(pages)+page] = '{destination, TLB_OK};
    end

    for (int index = 0; index < int'(iterations); index++) begin
      int vd;
      longint unsigned at;
      vd = 8 * (1 + index % 3);
      at = 64'(offset) + 64'(index * 512);
      prog.push_back(make_insn(0, OP_NORMAL, 3, 8, vd, VaFrames + at, 64, 0, 1));
      prog.push_back(make_insn(1, OP_NORMAL, 3, 8, vd, VaFrames + 64'(pages) * 4096 + at, 64, 0, 1));
    end
    frame_log = 1;
    run_program(100000);
    frame_log = 0;

    read_pct  = middle_rate(r_beat_cycles);
    write_pct = middle_rate(w_beat_cycles);
    $display("copy on %s frames, offset %0d: read %0.1f%%, write %0.1f%% of 32 bytes per cycle",
             placement, offset, read_pct, write_pct);
    if (r_beat_cycles.size() != iterations * 16 || w_beat_cycles.size() != iterations * 16) begin
      fail($sformatf("copy moved %0d read and %0d write beats, expected %0d each",
                     r_beat_cycles.size(), w_beat_cycles.size(), iterations * 16));
    end
    if (read_pct < real'(target_pct) || write_pct < real'(target_pct)) begin
      fail($sformatf("copy bandwidth below %0d%% of 32 bytes per cycle", target_pct));
    end
  endtask

  // Stores to frames F + 4, F and F + 2 complete and wait long for their
  // responses. Loads of frame F + 1 and of other lines of frames F and F + 2
  // must not wait for them, and loads of the bytes they wrote must. Four long
  // loads from frame F + 3 fill the reorder buffer first, so the later loads
  // decide their reads only after the stores have completed.
  typedef struct {
    longint unsigned va;
    longint unsigned line;
    bit              store;
    int              wait_for;
  } access_t;

  task automatic run_order_frames();
    access_t accesses[$];
    int unsigned first_response;

    fixed_memory = 1;
    fixed_latency = 60;
    b_extra = 300;
    ready_percent = 100;
    rq_ready_percent = 100;
    dispatch_percent = 100;
    tlb_lat_max = 0;
    for (int page = 0; page < 5; page++) begin
      map4k[(VaFrames>>12)+page] = '{FrameBase + 64'(page), TLB_OK};
    end
    for (int index = 0; index < 4; index++) begin
      prog.push_back(make_insn(0, OP_NORMAL, 3, 8, 16 + 8 * (index % 2),
                               VaFrames + 64'h3000 + 64'(index * 512), 64, 0, 1));
    end

    accesses.push_back('{VaFrames + 64'h4100, (FrameBase + 4) << 12 | 64'h100, 1, -1});
    accesses.push_back('{VaFrames + 64'h0100, FrameBase << 12 | 64'h100, 1, -1});
    accesses.push_back('{VaFrames + 64'h2100, (FrameBase + 2) << 12 | 64'h100, 1, -1});
    accesses.push_back('{VaFrames + 64'h1100, (FrameBase + 1) << 12 | 64'h100, 0, -1});
    accesses.push_back('{VaFrames + 64'h0800, FrameBase << 12 | 64'h800, 0, -1});
    accesses.push_back('{VaFrames + 64'h2000, (FrameBase + 2) << 12, 0, -1});
    accesses.push_back('{VaFrames + 64'h0100, FrameBase << 12 | 64'h100, 0, 1});
    accesses.push_back('{VaFrames + 64'h2120, (FrameBase + 2) << 12 | 64'h120, 0, 2});
    foreach (accesses[index]) begin
      prog.push_back(make_insn(accesses[index].store, OP_NORMAL, 3, 1, 8 + index,
                               accesses[index].va, 8, 0, 1));
    end
    frame_log = 1;
    run_program(20000);
    frame_log = 0;

    first_response = '1;
    foreach (b_cycle_of[addr]) begin
      if (b_cycle_of[addr] < first_response) first_response = b_cycle_of[addr];
    end
    foreach (accesses[index]) begin
      longint unsigned line, written;
      if (accesses[index].store) continue;
      line = accesses[index].line;
      if (!ar_cycle_of.exists(line)) begin
        fail($sformatf("load %0d never read %h", index, line));
        continue;
      end
      $display("load %0d reads %h at cycle %0d, first write response at %0d", index, line,
               ar_cycle_of[line], first_response);
      if (accesses[index].wait_for < 0) begin
        if (ar_cycle_of[line] >= first_response) begin
          fail($sformatf("load %0d of %h waited for write responses of other lines", index, line));
        end
      end else begin
        written = accesses[accesses[index].wait_for].line;
        if (!b_cycle_of.exists(written)) begin
          fail($sformatf("store %0d got no response", accesses[index].wait_for));
        end else if (ar_cycle_of[line] <= b_cycle_of[written]) begin
          fail($sformatf("load %0d of %h read before the response of store %0d", index, line,
                         accesses[index].wait_for));
        end
      end
    end
  endtask

  // First bus request of unit-stride segment accesses. It needs only the
  // translation of the first page, so AR or AW rises within a plain
  // unit-stride access's few cycles of the first TLB response. A masked access
  // may first gather the field elements of its first 32-byte line.
  localparam int unsigned FirstBurstBound = 24;
  localparam int unsigned FirstBurstMaskedBound = 64;

  task automatic first_burst_case(insn_t insn, int inactive, inout int unsigned missed,
                                  inout int unsigned cases);
    int unsigned start, rsp_at, req_at, first, bound;
    bit rsp_seen, req_seen;
    first = next_insn;
    prog.push_back(insn);
    init_state();
    if (!insn.vm) begin
      for (int elem = 0; elem < 512; elem++) vrf[elem/8][elem%8] = elem >= inactive;
      ref_vrf = vrf;
    end
    start = cycle;
    rsp_seen = 0;
    req_seen = 0;
    rsp_at = 0;
    req_at = 0;
    while (!req_seen && cycle - start < 5000) begin
      @(posedge clk);
      if (!rsp_seen && tlb_rsp_valid) begin
        rsp_seen = 1;
        rsp_at = cycle;
      end
      if (ar_valid || aw_valid) begin
        req_seen = 1;
        req_at = cycle;
      end
    end
    wait_done(20000);
    check_results(first);
    bound = insn.vm ? FirstBurstBound : FirstBurstMaskedBound;
    cases++;
    $display("first burst %s%s nf %0d eew %0d vl %0d vstart %0d vm %0b base %h: %s %0d cycles after the first translation, bound %0d",
             insn.store ? "store" : "load", insn.kind == OP_FF ? " ff" : "", insn.nf,
             8 << insn.eew, insn.evl, insn.vstart, insn.vm, insn.base,
             insn.store ? "AW" : "AR", req_at - rsp_at, bound);
    if (!rsp_seen || !req_seen || req_at - rsp_at > bound) missed++;
  endtask

  task automatic run_segment_first_burst();
    int unsigned missed, cases;
    missed = 0;
    cases = 0;
    ready_percent = 100;
    rq_ready_percent = 100;
    dispatch_percent = 100;
    tlb_lat_max = 0;
    for (int eew = 0; eew < 4; eew++) begin
      for (int kind = 0; kind < 3; kind++) begin
        bit store, ff;
        int bytes, vlmax4, vlmax1;
        store = kind == 1;
        ff = kind == 2;
        bytes = 1 << eew;
        vlmax4 = 256 >> eew;
        vlmax1 = 64 >> eew;
        // Two fields of four registers from a page start, 512 bytes
        first_burst_case(mode_insn(MOP_UNIT, store, eew, eew, 32, 2, vlmax4, 0, 1, 8,
                                   Va4k + 64'h2000, 0, ff), 0, missed, cases);
        // Eight fields, resumed, from a base off its line
        first_burst_case(mode_insn(MOP_UNIT, store, eew, eew, 8, 8, vlmax1, 5, 1, 8,
                                   Va4k + 64'h3000 + 64'(8 * bytes), 0, ff), 0, missed, cases);
        // Three fields from just before a page end
        first_burst_case(mode_insn(MOP_UNIT, store, eew, eew, 16, 3, 2 * vlmax1, 0, 1, 8,
                                   Va4k + 64'h5000 - 64'(2 * 3 * bytes + bytes), 0, ff), 0,
                         missed, cases);
        // Masked, the first segments inactive, and masked with all active
        first_burst_case(mode_insn(MOP_UNIT, store, eew, eew, 32, 2, vlmax4, 0, 0, 8,
                                   Va4k + 64'h6000, 0, ff), vlmax4 / 3, missed, cases);
        first_burst_case(mode_insn(MOP_UNIT, store, eew, eew, 8, 8, vlmax1, 0, 0, 8,
                                   Va4k + 64'h7000, 0, ff), 0, missed, cases);
      end
    end
    $display("segment first burst: %0d of %0d cases over their bound", missed, cases);
    if (missed != 0) fail("first bus request of a unit-stride segment access waits past its first page");
  endtask

  // Masked strided, indexed and segment accesses whose first k elements are
  // inactive. Element k is active and the later ones are random. The bounds
  // count from acceptance and do not grow with k. Mask words reach the walker
  // one per cycle, so 511 inactive elements may add 16 word cycles and a
  // 10-step stride multiply to the 20 or so cycles of a plain access, and a
  // masked segment access may also gather the 32 field elements of its first
  // line. An access with no active element completes in about the time of a
  // masked unit-stride one.
  localparam int unsigned SkipRequestBound = 48;
  localparam int unsigned SkipSegmentRequestBound = 80;
  localparam int unsigned SkipEmptyBound = 48;

  typedef struct {
    insn_t insn;
    int    index_fill;
    string name;
  } skip_kind_t;

  function automatic skip_kind_t skip_kind(int kind);
    skip_kind_t result;
    result.index_fill = -1;
    case (kind)
      0: begin
        result.insn = mode_insn(MOP_STRIDED, 0, 0, 0, 64, 1, 512, 0, 0, 8, Va4k + 64'h1000, 1, 0);
        result.name = "vlse8 stride 1";
      end
      1: begin
        result.insn = mode_insn(MOP_STRIDED, 1, 0, 0, 64, 1, 512, 0, 0, 8, Va4k + 64'h4000, 3, 0);
        result.name = "vsse8 stride 3";
      end
      2: begin
        result.insn = mode_insn(MOP_STRIDED, 0, 3, 3, 64, 1, 64, 0, 0, 8, Va4k + 64'h9000, -72, 0);
        result.name = "vlse64 stride -72";
      end
      3: begin
        result.insn = mode_insn(MOP_STRIDED, 1, 0, 0, 16, 3, 128, 0, 0, 8, Va4k + 64'h2000, 7, 0);
        result.name = "vssseg3e8 stride 7";
      end
      4: begin
        result.insn = mode_insn(MOP_INDEX_U, 0, 0, 0, 64, 1, 512, 0, 0, 8, Va4k + 64'h2000, 0, 0);
        result.index_fill = 0;
        result.name = "vluxei8";
      end
      5: begin
        result.insn = mode_insn(MOP_INDEX_U, 1, 1, 0, 32, 1, 256, 0, 0, 8, Va4k + 64'h8000, 0, 0);
        result.index_fill = 1;
        result.name = "vsuxei16";
      end
      6: begin
        result.insn = mode_insn(MOP_INDEX_O, 0, 3, 0, 8, 2, 64, 0, 0, 8, Va4k, 0, 0);
        result.index_fill = 3;
        result.name = "vloxseg2ei64";
      end
      7: begin
        result.insn = mode_insn(MOP_UNIT, 0, 0, 0, 32, 2, 256, 0, 0, 8, Va4k + 64'h3000, 0, 0);
        result.name = "vlseg2e8";
      end
      8: begin
        result.insn = mode_insn(MOP_UNIT, 1, 0, 0, 32, 2, 256, 0, 0, 8, Va4k + 64'h5000, 0, 0);
        result.name = "vsseg2e8";
      end
      9: begin
        result.insn = mode_insn(MOP_UNIT, 0, 2, 2, 16, 4, 32, 0, 0, 8, Va4k + 64'h6000, 0, 0);
        result.name = "vlseg4e32";
      end
      default: begin
        result.insn = mode_insn(MOP_UNIT, 0, 0, 0, 32, 2, 256, 0, 0, 8, Va4k + 64'h7000, 0, 1);
        result.name = "vlseg2e8ff";
      end
    endcase
    return result;
  endfunction

  task automatic skip_case(skip_kind_t kind, int leading, int vstart, inout int unsigned missed,
                           inout int unsigned cases);
    int unsigned start, accept_at, req_at, done_at, bound;
    bit accepted, req_seen, done_seen, none, segment, over;
    int first;
    insn_t insn;
    insn = kind.insn;
    insn.vstart = vstart;
    none = leading >= insn.evl;
    segment = insn.mop == MOP_UNIT;
    index_fill = kind.index_fill;
    first = next_insn;
    prog.push_back(insn);
    init_state();
    for (int elem = 0; elem < 512; elem++) begin
      vrf[elem/8][elem%8] = elem == leading || (elem > leading && chance(50));
    end
    ref_vrf = vrf;

    start = cycle;
    accepted = 0;
    req_seen = 0;
    done_seen = 0;
    accept_at = 0;
    req_at = 0;
    done_at = 0;
    while (!(req_seen && done_seen) && cycle - start < 20000) begin
      @(posedge clk);
      if (!accepted && disp_valid && disp_ready) begin
        accepted  = 1;
        accept_at = cycle;
      end
      if (accepted && !req_seen && (ar_valid || aw_valid)) begin
        req_seen = 1;
        req_at = cycle;
      end
      if (accepted && !done_seen && cpl_valid) begin
        done_seen = 1;
        done_at = cycle;
        if (none) req_seen = 1;
      end
    end
    wait_done(20000);
    check_results(first);

    cases++;
    if (none) begin
      bound = SkipEmptyBound;
      over = !done_seen || done_at - accept_at > bound;
      $display("skip %s vl %0d vstart %0d, no active element: done %0d cycles after acceptance, bound %0d",
               kind.name, insn.evl, vstart, done_at - accept_at, bound);
    end else begin
      bound = segment ? SkipSegmentRequestBound : SkipRequestBound;
      over = !req_seen || req_at - accept_at > bound;
      $display("skip %s vl %0d vstart %0d, %0d leading inactive: %s %0d cycles after acceptance, bound %0d",
               kind.name, insn.evl, vstart, leading, insn.store ? "AW" : "AR", req_at - accept_at,
               bound);
    end
    if (over) missed++;
  endtask

  task automatic run_masked_skip();
    int unsigned missed, cases;
    int leads[$];
    missed = 0;
    cases = 0;
    fixed_memory = 1;
    fixed_latency = 20;
    ready_percent = 100;
    rq_ready_percent = 100;
    dispatch_percent = 100;
    vrf_lat_max = 0;
    tlb_lat_max = 0;
    for (int kind = 0; kind < 11; kind++) begin
      skip_kind_t current;
      current = skip_kind(kind);
      leads = '{0, 1, 31, 32, 64, 255, current.insn.evl - 1, current.insn.evl};
      leads.sort();
      foreach (leads[index]) begin
        bit seen;
        seen = 0;
        for (int earlier = 0; earlier < index; earlier++) seen |= leads[earlier] == leads[index];
        if (leads[index] > current.insn.evl || seen) continue;
        skip_case(current, leads[index], 0, missed, cases);
      end
    end

    // Resumed accesses
    skip_case(skip_kind(0), 300, 37, missed, cases);
    skip_case(skip_kind(0), 512, 37, missed, cases);
    skip_case(skip_kind(4), 400, 100, missed, cases);
    skip_case(skip_kind(7), 200, 3, missed, cases);
    skip_case(skip_kind(8), 256, 3, missed, cases);
    $display("masked skip: %0d of %0d cases over their bound", missed, cases);
    if (missed != 0) fail("leading inactive elements delay the first bus request or the response");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h2545_f491_4f6c_dd1d ^ (64'(seed) << 17) ^ 64'(seed);
    for (int index = 0; index < 10; index++) void'(rnd(2));
    disp_valid = 1'b0;
    kill = 1'b0;
    flush = '0;
    irq_clear = 1'b0;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    run_test();
    if (test_name != "bandwidth") begin
      $display("%0d instructions, %0d faults, %0d kills, %0d bus errors, %0d TLB requests",
               prog.size(), faults_seen, kills_done, errors_sent, tlb_requests);
      $display("%0d requests of flushed slots met their kill", flushed_requests);
    end
    if (faults_seen != 0)
      $display("longest fault answer %0d cycles after its TLB response", max_fault_latency);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(64'(MaxCycles) * 10);
    watchdog("cycle watchdog expired");
  end

endmodule
