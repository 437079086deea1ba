// AXI4 slave memory model with protocol checks and the bus-error interrupt check
module tb_axi_mem
  import mvu_pkg::*;
  import mvu_tb_pkg::*;
(
  input  logic               clk_i,
  input  logic               rst_ni,

  input  logic               ar_valid_i,
  output logic               ar_ready_o,
  input  axi_ar_t            ar_i,
  output logic               r_valid_o,
  input  logic               r_ready_i,
  output axi_r_t             r_o,
  input  logic               aw_valid_i,
  output logic               aw_ready_o,
  input  axi_aw_t            aw_i,
  input  logic               w_valid_i,
  output logic               w_ready_o,
  input  axi_w_t             w_i,
  output logic               b_valid_o,
  input  logic               b_ready_i,
  output axi_b_t             b_o,

  input  logic               bus_err_irq_i,
  input  logic [PADDR_W-1:0] bus_err_addr_i,
  input  logic               bus_err_clear_i
);

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    int                    beat;
    longint                due;
    int                    err_beat;
    logic [1:0]            err_resp;
  } read_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } wbeat_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
  } aw_entry_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    longint                due;
    logic [1:0]            resp;
    wbeat_t                beats[$];
  } write_t;

  read_t     reads[$];
  bit        id_busy[AXI_MAX_READS];
  aw_entry_t aws[$];
  wbeat_t    wbeats[$];
  wbeat_t    wbursts[$][$];
  write_t    writes[$];
  int        writes_outstanding;
  tb_rand    rng;
  bit        trace = $test$plusargs("trace");
  bit        no_interleave = $test$plusargs("no_interleave");
  bit        r_in_order = $test$plusargs("r_in_order");

  logic      ar_ready_q;
  logic      aw_ready_q;
  logic      w_ready_q;
  logic      r_valid_q;
  axi_r_t    r_q;
  int        r_index_q;
  int        taken;
  int        chosen;
  write_t    answered;
  logic      b_valid_q;
  axi_b_t    b_q;
  logic [AXI_ADDR_W-1:0] b_addr_q;

  // Expected bus-error interrupt state
  bit                    irq_expected;
  logic [AXI_ADDR_W-1:0] irq_address[$];

  assign ar_ready_o = ar_ready_q;
  assign aw_ready_o = aw_ready_q;
  assign w_ready_o = w_ready_q;
  assign r_valid_o = r_valid_q;
  assign r_o = r_q;
  assign b_valid_o = b_valid_q;
  assign b_o = b_q;

  function automatic logic [AXI_ADDR_W-1:0] beat_address(logic [AXI_ADDR_W-1:0] start, int beat);
    return {start[AXI_ADDR_W-1:5], 5'd0} + AXI_ADDR_W'(beat * GROUP_BYTES);
  endfunction

  // Size, burst type and the 4 KiB rule, common to AR and AW
  function automatic void check_burst(string channel, logic [AXI_ADDR_W-1:0] addr,
                                      logic [AXI_LEN_W-1:0] len, logic [2:0] size,
                                      logic [1:0] burst);
    logic [AXI_ADDR_W-1:0] last = beat_address(addr, int'(len)) + AXI_ADDR_W'(GROUP_BYTES - 1);
    if (size != 3'd5) env.fail($sformatf("%s size %0d at %h", channel, size, addr));
    if (burst != AXI_BURST_INCR) env.fail($sformatf("%s burst type %0d at %h", channel, burst, addr));
    if (last[AXI_ADDR_W-1:AXI_BOUNDARY_W] != addr[AXI_ADDR_W-1:AXI_BOUNDARY_W])
      env.fail($sformatf("%s burst at %h with %0d beats crosses 4 KiB", channel, addr, len + 1));
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_beat(logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] data;
    for (int b = 0; b < GROUP_BYTES; b++) data[8*b+:8] = env.peek(addr + AXI_ADDR_W'(b));
    return data;
  endfunction

  function automatic int latency();
    return rng.range(env.mem_lat_min, env.mem_lat_max);
  endfunction

  // Pair complete W bursts with AWs in order
  function automatic void match_writes();
    while (aws.size() > 0 && wbursts.size() > 0) begin
      aw_entry_t aw = aws.pop_front();
      write_t    write;
      write.beats = wbursts.pop_front();
      if (write.beats.size() != aw.beats)
        env.fail($sformatf("write burst at %h has %0d W beats, AW len gives %0d", aw.addr,
                           write.beats.size(), aw.beats));
      if ((write.beats[0].strb & ((32'd1 << aw.addr[4:0]) - 1)) != 0)
        env.fail($sformatf("write at %h strobes bytes below the start address: %h", aw.addr,
                           write.beats[0].strb));
      write.addr = aw.addr;
      write.due = env.cycle + longint'(latency());
      write.resp = AXI_RESP_OKAY;
      if (rng.chance(env.b_err_pct)) write.resp = rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      writes.push_back(write);
    end
  endfunction

  // Writes reach memory when their response is sent, so a read that the
  // block issues before that response sees the old data
  function automatic void commit_write(write_t write);
    foreach (write.beats[k]) begin
      logic [AXI_ADDR_W-1:0] addr = beat_address(write.addr, k);
      for (int b = 0; b < GROUP_BYTES; b++)
        if (write.beats[k].strb[b]) env.mem[addr+AXI_ADDR_W'(b)] = write.beats[k].data[8*b+:8];
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (env != null && rng == null) rng = new(64'(env.seed) + 64'd303);
    if (env == null) begin
    end else if (!rst_ni) begin
      reads.delete();
      aws.delete();
      wbeats.delete();
      wbursts.delete();
      writes.delete();
      foreach (id_busy[k]) id_busy[k] = 1'b0;
      writes_outstanding = 0;
      irq_expected = 1'b0;
      irq_address.delete();
      ar_ready_q <= 1'b0;
      aw_ready_q <= 1'b0;
      w_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      r_q <= '0;
      b_q <= '0;
    end else begin
      bit                    error_seen;
      logic [AXI_ADDR_W-1:0] error_address[$];
      int                    ready_reads[$];

      // Block variables are static, so the lists are emptied every cycle
      error_address.delete();
      ready_reads.delete();

      // Bus-error interrupt against the expected state
      if (bus_err_irq_i != irq_expected)
        env.fail($sformatf("bus_err_irq_o is %0d, expected %0d", bus_err_irq_i, irq_expected));
      else if (irq_expected && !(bus_err_addr_i inside {irq_address}))
        env.fail($sformatf("bus_err_addr_o is %h, expected %h", bus_err_addr_i, irq_address[0]));

      // AR
      if (ar_valid_i && ar_ready_q) begin
        read_t read;
        check_burst("read", ar_i.addr, ar_i.len, ar_i.size, ar_i.burst);
        if (id_busy[ar_i.id])
          env.fail($sformatf("read id %0d reused while its burst is outstanding", ar_i.id));
        id_busy[ar_i.id] = 1'b1;
        read.id = ar_i.id;
        read.addr = ar_i.addr;
        read.beats = int'(ar_i.len) + 1;
        read.beat = 0;
        read.due = env.cycle + longint'(latency());
        read.err_beat = rng.chance(env.r_err_pct) ? rng.range(0, int'(ar_i.len)) : -1;
        read.err_resp = rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
        reads.push_back(read);
        if (trace) env.note($sformatf("AR id %0d addr %h len %0d", ar_i.id, ar_i.addr, ar_i.len));
        env.progress();
      end

      // AW and W
      if (aw_valid_i && aw_ready_q) begin
        check_burst("write", aw_i.addr, aw_i.len, aw_i.size, aw_i.burst);
        if (aw_i.id != '0) env.fail($sformatf("write id %0d, expected 0", aw_i.id));
        if (writes_outstanding >= AXI_MAX_WRITES)
          env.fail($sformatf("write burst at %h with %0d already outstanding", aw_i.addr,
                             writes_outstanding));
        writes_outstanding++;
        aws.push_back('{addr: aw_i.addr, beats: int'(aw_i.len) + 1});
        if (trace) env.note($sformatf("AW addr %h len %0d", aw_i.addr, aw_i.len));
        env.progress();
      end
      if (w_valid_i && w_ready_q) begin
        wbeats.push_back('{data: w_i.data, strb: w_i.strb});
        if (trace) env.note($sformatf("W strb %h last %0d", w_i.strb, w_i.last));
        if (w_i.last) begin
          wbursts.push_back(wbeats);
          wbeats.delete();
        end
        if (env.measure) begin
          if (env.w_first < 0) env.w_first = env.cycle;
          env.w_last = env.cycle;
          env.w_beats++;
        end
        env.progress();
      end
      match_writes();

      // R beat taken
      error_seen = 1'b0;
      if (r_valid_q && r_ready_i) begin
        taken = r_index_q;
        if (trace)
          env.note($sformatf("R id %0d last %0d resp %0d (burst %0d beat %0d of %0d, %0d open)", r_q.id,
                             r_q.last, r_q.resp, taken, reads[taken].beat, reads[taken].beats,
                             reads.size()));
        if (r_q.resp != AXI_RESP_OKAY) begin
          error_seen = 1'b1;
          error_address.push_back(reads[taken].addr);
          env.bus_errors++;
        end
        reads[taken].beat++;
        if (reads[taken].beat == reads[taken].beats) begin
          id_busy[reads[taken].id] = 1'b0;
          reads.delete(taken);
        end else begin
          reads[taken].due = env.cycle + (rng.chance(env.r_gap_pct) ? rng.range(1, 4) : 0);
        end
        if (env.measure) begin
          if (env.r_first < 0) env.r_first = env.cycle;
          env.r_last = env.cycle;
          env.r_beats++;
        end
        env.progress();
      end

      // Next R beat: any read whose data is due, so ids interleave
      if (!r_valid_q || r_ready_i) begin
        r_valid_q <= 1'b0;
        foreach (reads[k]) if (reads[k].due <= env.cycle) ready_reads.push_back(k);

        // Debug knobs: finish one burst before the next, or also keep AR order
        if (r_in_order && reads.size() > 0) begin
          ready_reads.delete();
          if (reads[0].due <= env.cycle) ready_reads.push_back(0);
        end else if (no_interleave) begin
          foreach (reads[k]) if (reads[k].beat > 0) begin
            ready_reads.delete();
            if (reads[k].due <= env.cycle) ready_reads.push_back(k);
          end
        end

        if (ready_reads.size() > 0 && !rng.chance(env.r_gap_pct)) begin
          axi_r_t beat;
          chosen = ready_reads[rng.range(0, ready_reads.size() - 1)];
          beat.id = reads[chosen].id;
          beat.data = read_beat(beat_address(reads[chosen].addr, reads[chosen].beat));
          beat.last = reads[chosen].beat == reads[chosen].beats - 1;
          beat.resp = reads[chosen].beat == reads[chosen].err_beat ? reads[chosen].err_resp :
                      AXI_RESP_OKAY;
          r_valid_q <= 1'b1;
          r_q <= beat;
          r_index_q = chosen;
        end
      end

      // B taken
      if (b_valid_q && b_ready_i) begin
        if (b_q.resp != AXI_RESP_OKAY) begin
          error_seen = 1'b1;
          error_address.push_back(b_addr_q);
          env.bus_errors++;
        end
        writes_outstanding--;
        if (trace) env.note($sformatf("B resp %0d", b_q.resp));
        b_valid_q <= 1'b0;
        env.progress();
      end

      // Next B, in order
      if ((!b_valid_q || b_ready_i) && writes.size() > 0 && writes[0].due <= env.cycle &&
          !rng.chance(env.b_gap_pct)) begin
        answered = writes.pop_front();
        commit_write(answered);
        b_valid_q <= 1'b1;
        b_q.id <= '0;
        b_q.resp <= answered.resp;
        b_addr_q <= answered.addr;
      end

      // Interrupt state for the next cycle: a new error wins over a clear
      if (error_seen && (!irq_expected || bus_err_clear_i)) begin
        irq_expected = 1'b1;
        irq_address = error_address;
      end else if (bus_err_clear_i) begin
        irq_expected = 1'b0;
        irq_address.delete();
      end

      ar_ready_q <= rng.chance(env.ar_ready_pct);
      aw_ready_q <= rng.chance(env.aw_ready_pct);
      w_ready_q <= rng.chance(env.w_ready_pct);
    end
  end

  // Outstanding transactions by id, for the watchdog report
  function automatic string waiting();
    string text = "";
    for (int id = 0; id < AXI_MAX_READS; id++) begin
      foreach (reads[k]) begin
        if (reads[k].id != AXI_ID_W'(id)) continue;
        text = {text, $sformatf("read id %0d addr %h beat %0d of %0d due %0d; ", id,
                                reads[k].addr, reads[k].beat, reads[k].beats, reads[k].due)};
      end
    end
    if (aws.size() + wbursts.size() + wbeats.size() + writes.size() + int'(b_valid_q) > 0)
      text = {text, $sformatf("write id 0: %0d bursts outstanding, %0d AW without data, %0d W beats and %0d W bursts without AW, %0d waiting for B, B valid %0d; ",
                              writes_outstanding, aws.size(), wbeats.size(), wbursts.size(),
                              writes.size(), b_valid_q)};
    if (ar_valid_i && !ar_ready_q) text = {text, $sformatf("AR id %0d waiting for ready; ", ar_i.id)};
    if (aw_valid_i && !aw_ready_q) text = {text, "AW waiting for ready; "};
    if (w_valid_i && !w_ready_q) text = {text, "W waiting for ready; "};
    if (text == "") return "none";
    return text;
  endfunction

  // Empty string when nothing is left in the memory
  function automatic string leftover();
    if (reads.size() == 0 && aws.size() == 0 && writes.size() == 0 && !b_valid_q &&
        wbeats.size() == 0 && wbursts.size() == 0)
      return "";
    return $sformatf("%0d reads, %0d AW without data, %0d W beats and %0d W bursts without AW, %0d writes and %0d B unanswered",
                     reads.size(), aws.size(), wbeats.size(), wbursts.size(), writes.size(),
                     b_valid_q);
  endfunction

endmodule
