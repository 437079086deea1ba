// Checks the model's FP arithmetic against softfloat vectors, and the whole
// instruction model against a Spike replay (+test=spike)
module tb_ref_fp;
  import mvu_pkg::*;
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
      "add": return fp_add(a, b, source, rm);
      "sub": return fp_sub(a, b, source, rm);
      "mul": return fp_mul(a, b, source, rm);
      "fma": return fp_fma(a, b, c, source, rm);
      "fmsac": return fp_muladd(a, b, c, source, rm, 1'b0, 1'b1);
      "fnmacc": return fp_muladd(a, b, c, source, rm, 1'b1, 1'b1);
      "fnmsac": return fp_muladd(a, b, c, source, rm, 1'b1, 1'b0);
      "wadd": return fp_wadd(a, b, source, rm);
      "wsub": return fp_wsub(a, b, source, rm);
      "waddw": return fp_wadd_w(a, b, source, rm);
      "wsubw": return fp_wsub_w(a, b, source, rm);
      "wmul": return fp_wmul(a, b, source, rm);
      "wmacc": return fp_wmuladd(a, b, c, source, rm, 1'b0, 1'b0);
      "wmsac": return fp_wmuladd(a, b, c, source, rm, 1'b0, 1'b1);
      "wnmacc": return fp_wmuladd(a, b, c, source, rm, 1'b1, 1'b1);
      "wnmsac": return fp_wmuladd(a, b, c, source, rm, 1'b1, 1'b0);
      "min": return fp_min(a, b, source);
      "max": return fp_max(a, b, source);
      "eq": return fp_eq(a, b, source);
      "ne": return fp_ne(a, b, source);
      "lt": return fp_lt(a, b, source);
      "le": return fp_le(a, b, source);
      "gt": return fp_gt(a, b, source);
      "ge": return fp_ge(a, b, source);
      "class": return fp_class(a, source);
      "sgnj": return fp_sgnj(a, b, source);
      "sgnjn": return fp_sgnjn(a, b, source);
      "sgnjx": return fp_sgnjx(a, b, source);
      "div": return fp_div(a, b, source, rm);
      "sqrt": return fp_sqrt(a, source, rm);
      "f2f": return fp_to_fp(a, source, target, rm);
      "f2i": return fp_to_int(a, source, target, 1'b1, rm);
      "f2u": return fp_to_int(a, source, target, 1'b0, rm);
      "i2f": return int_to_fp(a, source, 1'b1, target, rm);
      "u2f": return int_to_fp(a, source, 1'b0, target, rm);
      default: begin
        $display("TEST FAILED: unknown operation %s in the vector file", op);
        $fatal(1);
        return '0;
      end
    endcase
  endfunction

  // Spike replay
  task automatic run_spike(string path);
    mvu_ref_pkg::mvu_ref model = new();
    int fd = $fopen(path, "r");
    string line;
    int count = 0;
    int mismatches = 0;
    bit [4:0] flags = '0;
    mvu_ref_pkg::ref_resp_t resp;
    string where;

    if (fd == 0) begin
      $display("TEST FAILED: cannot open replay %s", path);
      $fatal(1);
    end
    for (int k = 0; k < 4; k++)
      model.map_page(64'h8000_0000 + 64'(k) * 64'h20_0000,
                     PADDR_W'(48'h8000_0000) + PADDR_W'(k * 32'h20_0000), 1'b1, TLB_OK);

    while ($fgets(
        line, fd
    ) > 0) begin
      bit [63:0] first;
      bit [63:0] second;
      bit [VLEN-1:0] value;
      int number;
      int size;
      bit [2:0] frm;
      bit [31:0] insn;
      bit [4:0] prior;
      bit [4:0] latest;
      int logged;
      bit bad = 1'b0;

      case (line.substr(
          0, 0
      ))
        "I": begin
          issue_req_t req;
          void'($sscanf(line, "I %h %h %h %h", insn, first, second, frm));
          req = '0;
          req.insn = insn;
          req.rs1 = first;
          req.rs2 = second;
          req.frm = frm;
          resp = model.step(req);
          count++;
          where = $sformatf("insn %0d (%08h)", count, insn);
          if (resp.trap) begin
            $display("MISMATCH %s: model traps with cause %0d, Spike retired it", where,
                     resp.cause);
            bad = 1'b1;
          end
        end
        "S": begin
          void'($sscanf(line, "S %h %d %h", first, size, second));
          for (int b = 0; b < size; b++) model.mem[PADDR_W'(first)+PADDR_W'(b)] = second[8*b+:8];
        end
        "V": begin
          void'($sscanf(line, "V %d %h", number, value));
          if (model.vreg[number] != value) begin
            $display("MISMATCH %s: v%0d\n  model %h\n  Spike %h", where, number,
                     model.vreg[number], value);
            bad = 1'b1;
          end
        end
        "C": begin
          bit [63:0] seen;
          void'($sscanf(line, "C %h %h", number, first));
          case (number)
            12'h008: seen = 64'(model.vstart);
            12'h009: seen = 64'(model.vxsat);
            12'h00a: seen = 64'(model.vxrm);
            12'h00f: seen = {61'd0, model.vxrm, model.vxsat};
            12'hc20: seen = 64'(model.vl);
            12'hc21: seen = model.vtype;
            default: seen = 64'(VLENB);
          endcase
          if (seen != first) begin
            $display("MISMATCH %s: CSR %03h model %h Spike %h", where, number, seen, first);
            bad = 1'b1;
          end
        end
        "X": begin
          void'($sscanf(line, "X %h", first));
          if (resp.scalar != first) begin
            $display("MISMATCH %s: scalar model %h Spike %h", where, resp.scalar, first);
            bad = 1'b1;
          end
        end
        "W": begin
          bit [63:0] seen = '0;
          void'($sscanf(line, "W %h %d %h", first, size, second));
          for (int b = 0; b < size; b++)
          seen[8*b+:8] = model.read_byte(PADDR_W'(first) + PADDR_W'(b));
          if (seen != second) begin
            $display("MISMATCH %s: memory %h model %h Spike %h", where, first, seen, second);
            bad = 1'b1;
          end
        end
        "F": begin
          // Spike writes fflags exactly when the instruction raised a flag
          void'($sscanf(line, "F %h %h %d", prior, latest, logged));
          if (logged != 0 ? (resp.fflags == 0 || (prior | resp.fflags) != latest)
                          : resp.fflags != 0) begin
            $display("MISMATCH %s: fflags model raised %b, Spike %b to %b", where, resp.fflags,
                     prior, latest);
            bad = 1'b1;
          end
        end
        default: ;
      endcase
      if (bad) mismatches++;
      if (mismatches >= 20) break;
      if (count % SETS_PER_CYCLE == 0) @(posedge clk);
    end
    $fclose(fd);

    if (count == 0) begin
      $display("TEST FAILED: no instructions in %s", path);
      $fatal(1);
    end else if (mismatches != 0) begin
      $display("TEST FAILED: %0d mismatches against Spike in %0d instructions", mismatches, count);
      $fatal(1);
    end
    $display("%0d instructions match Spike", count);
    $display("TEST PASSED");
    $finish;
  endtask

  task automatic run_vectors();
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
    string combination;
    string last_op = "";
    int last_source = 0;
    int last_target = 0;
    int last_rm = -1;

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
      // Lines come in blocks of one combination, so the name is built only between blocks
      if (op != last_op || source != last_source || target != last_target || rm != last_rm) begin
        combination = $sformatf("%s %0d %0d rm%0d", op, source, target, rm);
        last_op = op;
        last_source = source;
        last_target = target;
        last_rm = rm;
      end
      checked[combination]++;
      if ((seen.value & mask) != expected || seen.flags != expected_flags) begin
        mismatches++;
        failed[combination]++;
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
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "sample";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("vectors=%s", folder)) folder = "build/fpvec/ci";

    if (test_name == "spike") begin
      string replay;
      if (!$value$plusargs("replay=%s", replay)) begin
        $display("TEST FAILED: +replay=<file> is required");
        $fatal(1);
      end
      run_spike(replay);
    end else begin
      run_vectors();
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
