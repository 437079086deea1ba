// TLB model: answers from the model's page table, in order, after a random delay
module tb_tlb
  import mvu_pkg::*;
  import mvu_ref_pkg::*;
  import mvu_tb_pkg::*;
(
  input  logic     clk_i,
  input  logic     rst_ni,
  input  logic     kill_i,

  input  logic     req_valid_i,
  output logic     req_ready_o,
  input  tlb_req_t req_i,

  output logic     rsp_valid_o,
  output tlb_rsp_t rsp_o
);

  typedef struct {
    tlb_rsp_t rsp;
    longint   due;
    bit [VPN_W-1:0] vpn;
  } pending_t;

  pending_t pending[$];
  logic     ready_q;
  logic     rsp_valid_q;
  tlb_rsp_t rsp_q;
  longint   last_due;
  tb_rand   rng;
  pending_t answered;
  bit       trace = $test$plusargs("trace");

  assign req_ready_o = ready_q;
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  function automatic tlb_rsp_t lookup(tlb_req_t req);
    tlb_rsp_t rsp;
    rsp.id = req.id;
    rsp.huge = 1'b0;
    rsp.ppn = '0;
    rsp.status = TLB_PAGE_FAULT;
    if (env.model.pages.exists(req.vpn)) begin
      ref_page_t page = env.model.pages[req.vpn];
      rsp.status = page.status;
      rsp.huge = page.huge;
      rsp.ppn = page.ppn;

      // Bits below the 2 MiB frame are junk for a huge page, which the block must ignore
      if (page.huge) rsp.ppn[8:0] = 9'(rng.next());
    end
    if (rsp.status != TLB_OK) rsp.ppn = PPN_W'(rng.next());
    return rsp;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (env != null && rng == null) rng = new(64'(env.seed) + 64'd101);
    if (env == null) begin
    end else if (!rst_ni) begin
      pending.delete();
      ready_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
      last_due = 0;
    end else begin
      if (req_valid_i && ready_q) begin
        pending_t entry;
        automatic int extra = 0;
        if (pending.size() >= TLB_MAX_OUTSTANDING)
          env.fail($sformatf("TLB request with %0d already outstanding", pending.size()));
        if (env.tlb_slow_extra.exists(req_i.vpn)) extra = env.tlb_slow_extra[req_i.vpn];
        entry.rsp = lookup(req_i);
        entry.vpn = req_i.vpn;
        entry.due = env.cycle + longint'(rng.range(env.tlb_lat_min, env.tlb_lat_max) + extra);

        // In order, at least one cycle after the request
        if (entry.due <= last_due) entry.due = last_due + 1;
        last_due = entry.due;
        pending.push_back(entry);
        if (trace) env.note($sformatf("TLB request id %0d vpn %h store %0d", req_i.id, req_i.vpn, req_i.store));
        env.progress();
      end

      rsp_valid_q <= 1'b0;
      if (pending.size() > 0 && pending[0].due <= env.cycle + 1) begin
        answered = pending.pop_front();
        rsp_valid_q <= 1'b1;
        rsp_q <= answered.rsp;
        if (trace) env.note($sformatf("TLB response id %0d ppn %h huge %0d status %0d", answered.rsp.id, answered.rsp.ppn, answered.rsp.huge, answered.rsp.status));
        if (answered.rsp.status != TLB_OK) begin
          env.tlb_faults++;
          env.fault_rsp_cycle = env.cycle + 1;
          env.last_fault_cycle = env.cycle + 1;
        end
        env.progress();
      end
      ready_q <= rng.chance(env.tlb_ready_pct);
    end
  end

  function automatic string waiting();
    string text = $sformatf("%0d accepted and not answered", pending.size());
    foreach (pending[k])
      text = {text, $sformatf("; id %0d vpn %h due at cycle %0d", pending[k].rsp.id,
                              pending[k].vpn, pending[k].due)};
    if (req_valid_i && !ready_q)
      text = {text, $sformatf("; request id %0d vpn %h waiting for ready", req_i.id, req_i.vpn)};
    return text;
  endfunction

endmodule
