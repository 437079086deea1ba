// Unit testbench of mvu_perm_fadd and mvu_perm_fwiden against softfloat vectors

module tb_perm_fadd;
  import mvu_pkg::*;
  import mvu_perm_pkg::*;

  localparam int PartLines = 1000;
  localparam int SpecialMinPct = 30;
  localparam longint CycleLimit = 50_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUTs
  logic                      valid_in;
  fadd_op_e                  op;
  vsew_e                     fmt;
  frm_e                      frm;
  logic     [          63:0] a;
  logic     [          63:0] b;
  logic     [FADD_TAG_W-1:0] tag_in;
  logic                      valid_out;
  logic     [          63:0] result;
  logic     [           4:0] flags;
  logic     [FADD_TAG_W-1:0] tag_out;
  vsew_e                     widen_fmt;
  logic     [          63:0] widen_in;
  logic     [          63:0] widen_out;
  logic                      widen_invalid;

  mvu_perm_fadd dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (valid_in),
      .op_i    (op),
      .fmt_i   (fmt),
      .frm_i   (frm),
      .a_i     (a),
      .b_i     (b),
      .tag_i   (tag_in),
      .valid_o (valid_out),
      .result_o(result),
      .flags_o (flags),
      .tag_o   (tag_out)
  );

  mvu_perm_fwiden widen_dut (
      .fmt_i    (widen_fmt),
      .value_i  (widen_in),
      .value_o  (widen_out),
      .invalid_o(widen_invalid)
  );

  tb_coverage_reset u_coverage_reset (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // One reference vector
  typedef struct {
    string           op;
    int              width;
    int              rm;
    longint unsigned a;
    longint unsigned b;
    longint unsigned result;
    int              flags;
  } vec_t;

  typedef struct {
    vec_t   vec;
    longint cycle;
    int     tag;
  } flight_t;

  // Test knobs
  string test_name;
  int seed;
  int issue_pct;
  longint reset_at;
  string vec_path;
  int vec_file;
  bit vec_done;
  int part;
  int parts;
  int line_count;

  vec_t add_queue[$];
  vec_t widen_queue[$];
  flight_t flight[$];
  vec_t widen_held;
  bit widen_busy;
  int errors;
  int checked_sets;
  int special_sets;
  longint cycle;

  function automatic void fail(input string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  function automatic int exp_bits(input int width);
    return (width == 16) ? 5 : (width == 32) ? 8 : 11;
  endfunction

  function automatic bit is_special(input longint unsigned bits, input int width);
    int e;
    longint unsigned biased;
    e = exp_bits(width);
    biased = (bits >> (width - 1 - e)) & ((64'd1 << e) - 1);
    return biased == 0 || biased >= (64'd1 << e) - 4;
  endfunction

  function automatic bit special_set(input vec_t v);
    if (v.op == "widen") return is_special(v.a, v.width);
    return is_special(v.a, v.width) || is_special(v.b, v.width);
  endfunction

  function automatic vsew_e sew_of(input int width);
    return (width == 16) ? SEW_16 : (width == 32) ? SEW_32 : SEW_64;
  endfunction

  // Operand at its width with random bits above, which the DUTs must ignore
  function automatic logic [63:0] dirty(input longint unsigned value, input int width);
    logic [63:0] noise;
    noise = {$urandom, $urandom};
    if (width == 64) return value;
    return (noise << width) | value;
  endfunction

  function automatic string describe(input vec_t v);
    return $sformatf("%s %0d rm %0d a %h b %h", v.op, v.width, v.rm, v.a, v.b);
  endfunction

  // Reads one line of this test's part into its queue, 0 at the end of the file
  function automatic bit read_vector();
    string line;
    vec_t  v;
    while (!vec_done) begin
      if ($fgets(line, vec_file) == 0) begin
        vec_done = 1'b1;
        break;
      end
      if (line.len() < 2) continue;
      line_count++;
      if (((line_count - 1) / PartLines) % parts != part) continue;
      if ($sscanf(
              line, "%s %d %d %h %h %h %h", v.op, v.width, v.rm, v.a, v.b, v.result, v.flags
          ) != 7 || !(v.op inside {"add", "min", "max", "widen"}) ||
              !(v.width inside {16, 32, 64}) || v.rm < 0 || v.rm > 4) begin
        fail($sformatf("unparsed vector line: %s", line));
        continue;
      end
      if (v.op == "widen") widen_queue.push_back(v);
      else add_queue.push_back(v);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Checks

  task automatic check_adder();
    flight_t head;
    if (flight.size() != 0 && !valid_out && flight[0].cycle + FADD_STAGES == cycle) begin
      fail($sformatf(
           "no result for %s issued in cycle %0d", describe(flight[0].vec), flight[0].cycle));
      void'(flight.pop_front());
    end
    if (!valid_out) return;
    if (flight.size() == 0) begin
      fail("valid_o with nothing in flight");
      return;
    end
    head = flight.pop_front();
    checked_sets++;
    special_sets += special_set(head.vec);
    if (head.cycle + FADD_STAGES != cycle) begin
      fail($sformatf(
           "%s issued in cycle %0d came out after %0d cycles",
           describe(
               head.vec
           ),
           head.cycle,
           cycle - head.cycle
           ));
    end
    if (tag_out != FADD_TAG_W'(head.tag)) begin
      fail($sformatf("%s: tag %h, expected %h", describe(head.vec), tag_out, head.tag));
    end
    if (result != head.vec.result || flags != 5'(head.vec.flags)) begin
      fail($sformatf(
           "%s: result %h flags %h, expected %h flags %h",
           describe(
               head.vec
           ),
           result,
           flags,
           head.vec.result,
           head.vec.flags
           ));
    end
  endtask

  task automatic check_widen();
    logic [4:0] seen_flags;
    if (!widen_busy) return;
    widen_busy = 1'b0;
    checked_sets++;
    special_sets += special_set(widen_held);
    seen_flags = {widen_invalid, 4'b0};
    if (widen_out != widen_held.result || seen_flags != 5'(widen_held.flags)) begin
      fail($sformatf(
           "%s: result %h flags %h, expected %h flags %h",
           describe(
               widen_held
           ),
           widen_out,
           seen_flags,
           widen_held.result,
           widen_held.flags
           ));
    end
  endtask

  // Stimulus

  task automatic idle_inputs();
    valid_in = 1'b0;
    op = fadd_op_e'($urandom_range(2));
    fmt = vsew_e'($urandom_range(3, 1));
    frm = frm_e'($urandom_range(4));
    a = {$urandom, $urandom};
    b = {$urandom, $urandom};
    tag_in = FADD_TAG_W'($urandom);
  endtask

  task automatic issue(input vec_t v);
    flight_t entry;
    valid_in = 1'b1;
    op = (v.op == "add") ? FADD_ADD : (v.op == "min") ? FADD_MIN : FADD_MAX;
    fmt = sew_of(v.width);
    frm = frm_e'(v.rm);
    a = dirty(v.a, v.width);
    b = dirty(v.b, v.width);
    tag_in = FADD_TAG_W'($urandom);
    entry.vec = v;
    entry.cycle = cycle;
    entry.tag = int'(tag_in);
    flight.push_back(entry);
  endtask

  // A reset drops whatever is in flight, so those sets go round again
  task automatic pulse_reset();
    rst_n = 1'b0;
    idle_inputs();
    while (flight.size() != 0) add_queue.push_front(flight.pop_back().vec);
    repeat (3) begin
      @(negedge clk);
      cycle++;
      if (valid_out) fail("valid_o during reset");
    end
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "vectors";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    issue_pct = 100;
    reset_at  = 0;
    case (test_name)
      "vectors": ;
      "gaps": issue_pct = 60;
      "reset": begin
        issue_pct = 80;
        reset_at  = 2000;
      end
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $finish;
      end
    endcase
    part  = 0;
    parts = 1;
    if ($test$plusargs("part=")) begin
      string spec;
      void'($value$plusargs("part=%s", spec));
      if ($sscanf(spec, "%d/%d", part, parts) != 2 || parts < 1 || part >= parts) begin
        $display("TEST FAILED: bad +part=%s", spec);
        $finish;
      end
    end
    if (!$value$plusargs("vectors=%s", vec_path)) begin
      $display("TEST FAILED: no +vectors file");
      $finish;
    end
    vec_file = $fopen(vec_path, "r");
    if (vec_file == 0) begin
      $display("TEST FAILED: cannot open %s", vec_path);
      $finish;
    end

    idle_inputs();
    widen_fmt = SEW_16;
    widen_in = '0;
    cycle = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Inputs change on the falling edge, outputs are checked there too
    forever begin
      @(negedge clk);
      cycle++;
      check_adder();
      check_widen();
      if (vec_done && add_queue.size() == 0 && widen_queue.size() == 0 && flight.size() == 0) break;
      if (cycle > CycleLimit) begin
        fail("cycle limit reached");
        break;
      end
      if (reset_at != 0 && cycle % reset_at == 0) begin
        pulse_reset();
        continue;
      end
      while (add_queue.size() < 2 && widen_queue.size() < 2 && read_vector());
      if (add_queue.size() != 0 && $urandom_range(99) < issue_pct) issue(add_queue.pop_front());
      else idle_inputs();
      if (widen_queue.size() != 0) begin
        widen_held = widen_queue.pop_front();
        widen_busy = 1'b1;
        widen_fmt  = sew_of(widen_held.width);
        widen_in   = dirty(widen_held.a, widen_held.width);
      end
    end

    $display("checked %0d sets, %0d special", checked_sets, special_sets);
    if (checked_sets == 0) fail("no vector was checked");
    else if (special_sets * 100 < checked_sets * SpecialMinPct)
      fail($sformatf("special sets below %0d percent", SpecialMinPct));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches or protocol errors", errors);
    $finish;
  end

endmodule
