// Checks the model's FP arithmetic against softfloat vectors
module tb_ref_fp;
  import mvu_ref_fp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 10_000_000;
  localparam int unsigned SETS_PER_CYCLE = 1000;

  string test_name;
  string folder;
  int seed;
  bit clk;
  int cycles;

  int checked[string];
  int failed[string];

  function automatic fp_result_t evaluate(string op, int source, int target, bit [2:0] rm,
                                          bit [63:0] a, bit [63:0] b, bit [63:0] c);
    case (op)
      "add":  return fp_add(a, b, source, rm);
      "sub":  return fp_sub(a, b, source, rm);
      "mul":  return fp_mul(a, b, source, rm);
      "fma":  return fp_fma(a, b, c, source, rm);
      "div":  return fp_div(a, b, source, rm);
      "sqrt": return fp_sqrt(a, source, rm);
      "f2f":  return fp_to_fp(a, source, target, rm);
      "f2i":  return fp_to_int(a, source, target, 1'b1, rm);
      "f2u":  return fp_to_int(a, source, target, 1'b0, rm);
      "i2f":  return int_to_fp(a, source, 1'b1, target, rm);
      "u2f":  return int_to_fp(a, source, 1'b0, target, rm);
      default: begin
        $display("TEST FAILED: unknown operation %s in the vector file", op);
        $fatal(1);
        return '0;
      end
    endcase
  endfunction

  initial begin
    int fd;
    int total = 0;
    int mismatches = 0;
    string op;
    int source;
    int target;
    int rm;
    bit [63:0] a;
    bit [63:0] b;
    bit [63:0] c;
    bit [63:0] expected;
    bit [4:0] expected_flags;

    if (!$value$plusargs("test=%s", test_name)) test_name = "sample";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", folder)) folder = "build/fpvec/ci";

    fd = $fopen({folder, "/vectors.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s/vectors.txt (run dv/ref/gen_fp_vectors.py)", folder);
      $fatal(1);
    end

    while ($fscanf(
        fd, "%s %d %d %d %h %h %h %h %h", op, source, target, rm, a, b, c, expected, expected_flags
    ) == 9) begin
      fp_result_t seen;
      bit [63:0] mask;

      // A test name other than sample selects one operation
      if (test_name != "sample" && test_name != op) continue;

      mask = target >= 64 ? ~64'd0 : ~(~64'd0 << target);
      seen = evaluate(op, source, target, 3'(rm), a, b, c);
      total++;
      checked[$sformatf("%s %0d %0d rm%0d", op, source, target, rm)]++;
      if ((seen.value & mask) != expected || seen.flags != expected_flags) begin
        mismatches++;
        failed[$sformatf("%s %0d %0d rm%0d", op, source, target, rm)]++;
        $display(
            "MISMATCH %s %0d->%0d rm %0d a %h b %h c %h: got %h flags %b, expected %h flags %b", op,
            source, target, rm, a, b, c, seen.value & mask, seen.flags, expected, expected_flags);
      end
      if (total % SETS_PER_CYCLE == 0) @(posedge clk);
    end
    $fclose(fd);

    foreach (checked[key])
    $display(
        "%-22s %8d sets %6d mismatches", key, checked[key], failed.exists(key) ? failed[key] : 0
    );

    if (total == 0) begin
      $display("TEST FAILED: no vectors for %s in %s", test_name, folder);
      $fatal(1);
    end else if (mismatches != 0) begin
      $display("TEST FAILED: %0d of %0d FP results differ from softfloat", mismatches, total);
      $fatal(1);
    end else begin
      $display("%0d FP results match softfloat", total);
      $display("TEST PASSED");
      $finish;
    end
  end

  // Watchdog
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

endmodule
