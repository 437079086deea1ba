// Self-test of the reference model's permutation instructions
module tb_ref_perm;
  import mvu_pkg::*;
  import mvu_ref_pkg::*;

  localparam bit [2:0] FVV = 3'd1;
  localparam bit [2:0] MVV = 3'd2;

  localparam bit [5:0] VFREDUSUM = 6'b000001;
  localparam bit [5:0] VFREDOSUM = 6'b000011;
  localparam bit [5:0] VFWREDUSUM = 6'b110001;

  mvu_ref model;
  string test_name;
  int errors;
  string first_error;

  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    $display("ERROR: %s", message);
  endfunction

  function automatic ref_resp_t run(bit [31:0] insn, bit [63:0] rs1 = 0, bit [63:0] rs2 = 0,
                                    bit [2:0] frm = 3'd0);
    issue_req_t req;
    req.insn = insn;
    req.rs1  = rs1;
    req.rs2  = rs2;
    req.frm  = frm;
    req.tag  = '0;
    return model.step(req);
  endfunction

  function automatic bit [31:0] opv(bit [5:0] funct6, bit vm, bit [4:0] vs2, bit [4:0] vs1,
                                    bit [2:0] funct3, bit [4:0] vd);
    return {funct6, vm, vs2, vs1, funct3, vd, 7'h57};
  endfunction

  // vsetvli x1, x10, e<sew>, m<lmul>, tu, mu
  function automatic void set_vtype(int sew, bit [2:0] lmul, int vl);
    bit [2:0] code = sew == 16 ? 3'd1 : (sew == 32 ? 3'd2 : 3'd3);
    ref_resp_t resp = run({1'b0, 3'd0, 2'b00, code, lmul, 5'd10, 3'b111, 5'd1, 7'h57}, 64'(vl));
    if (resp.trap || int'(model.vl) != vl) fail($sformatf("vsetvli to vl %0d failed", vl));
  endfunction

  // One reduction into v1[0]: elements in v8, the scalar in v2[0]
  function automatic void check_sum(string name, bit [5:0] funct6, int sew, int vl,
                                    bit [63:0] elements[$], bit [63:0] start, bit [2:0] frm,
                                    bit [63:0] expected, bit [4:0] flags, bit vm = 1'b1);
    int width = funct6 == VFWREDUSUM ? 2 * sew : sew;
    ref_resp_t resp;
    model.vreg[8] = '0;
    model.vreg[9] = '0;
    model.vreg[1] = '0;
    foreach (elements[k]) model.write_elem(8, k, sew, elements[k]);
    model.write_elem(2, 0, width, start);
    set_vtype(sew, vl > VLEN / sew ? 3'd1 : 3'd0, vl);
    resp = run(opv(funct6, vm, 5'd8, 5'd2, FVV, 5'd1), 0, 0, frm);
    if (resp.trap) fail($sformatf("%s: trap cause %0d", name, resp.cause));
    if (model.read_elem(1, 0, width) != expected)
      fail($sformatf("%s: %h, expected %h", name, model.read_elem(1, 0, width), expected));
    if (resp.fflags != flags)
      fail($sformatf("%s: fflags %b, expected %b", name, resp.fflags, flags));
  endfunction

  // Each case is exact in the tree and rounds in element order, so an
  // element-order model gives another value
  task automatic test_tree();
    bit [63:0] e[$];

    // W 64, vl 10: a1 = e1 + e5 = 2 joins 2^53 in one add
    e = '{64'h4340_0000_0000_0000, 64'h3ff0_0000_0000_0000, 0, 0, 0, 64'h3ff0_0000_0000_0000,
          0, 0, 0, 0};
    check_sum("vfredusum e64", VFREDUSUM, 64, 10, e, 64'd0, 3'd0, 64'h4340_0000_0000_0001,
              5'd0);
    check_sum("vfredosum e64", VFREDOSUM, 64, 10, e, 64'd0, 3'd0, 64'h4340_0000_0000_0000,
              5'b00001);

    // W 32: t1 = (a1 + a3) + (a5 + a7) = 2, then t0 + t1
    e = '{64'h4b80_0000, 64'h3f80_0000, 0, 64'h3f80_0000};
    check_sum("vfredusum e32", VFREDUSUM, 32, 4, e, 64'd0, 3'd0, 64'h4b80_0001, 5'd0);

    // W 16: (t0 + t1) + (t2 + t3) with t2 + t3 = 2
    e = '{64'h6800, 0, 64'h3c00, 64'h3c00};
    check_sum("vfredusum e16", VFREDUSUM, 16, 4, e, 64'd0, 3'd0, 64'h6801, 5'd0);

    // FP16 widening uses the W 32 row, and vs1[0] is added last
    e = '{0, 64'h3c00, 0, 64'h3c00};
    check_sum("vfwredusum e16", VFWREDUSUM, 16, 4, e, 64'h4b80_0000, 3'd0, 64'h4b80_0001, 5'd0);

    // Nodes with one live input pass -0 on unchanged, no +0 identity
    e = '{64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000, 64'h8000_0000_0000_0000,
          64'h8000_0000_0000_0000};
    check_sum("vfredusum -0", VFREDUSUM, 64, 4, e, 64'h8000_0000_0000_0000, 3'd0,
              64'h8000_0000_0000_0000, 5'd0);

    // No active element: vs1[0] canonicalized with NV, the ordered sum passes it on
    model.vreg[0] = '0;
    check_sum("vfredusum empty", VFREDUSUM, 32, 4, e, 64'h7f80_0001, 3'd0, 64'h7fc0_0000,
              5'b10000, 1'b0);
    check_sum("vfredosum empty", VFREDOSUM, 32, 4, e, 64'h7f80_0001, 3'd0, 64'h7f80_0001, 5'd0,
              1'b0);
    check_sum("vfredusum vl 0", VFREDUSUM, 32, 0, e, 64'h7f80_0001, 3'd0, 64'd0, 5'd0);
  endtask

  // Spike replay
  task automatic test_spike();
    string replay_path;
    string image_path;
    string line;
    string token;
    string where;
    int fd;
    int count = 0;
    bit [47:0] address = '0;
    ref_resp_t resp;

    if (!$value$plusargs("replay=%s", replay_path)) fail("+replay=<file> is required");
    if (!$value$plusargs("image=%s", image_path)) fail("+image=<file> is required");
    for (int k = 0; k < 4; k++)
      model.map_page(64'h8000_0000 + 64'(k * (1 << 21)), 48'h8000_0000 + 48'(k * (1 << 21)),
                     1'b1, TLB_OK);

    fd = $fopen(image_path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open image %s", image_path));
      return;
    end
    while ($fscanf(fd, "%s", token) == 1) begin
      if (token.substr(0, 0) == "@") void'($sscanf(token, "@%h", address));
      else begin
        model.mem[address] = 8'(token.atohex());
        address++;
      end
    end
    $fclose(fd);

    fd = $fopen(replay_path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open replay %s", replay_path));
      return;
    end
    while ($fgets(line, fd) > 0) begin
      bit [31:0] insn;
      bit [63:0] first;
      bit [63:0] second;
      bit [2:0] frm;
      bit [VLEN-1:0] value;
      int number;
      int size;
      int logged;
      case (line.substr(0, 0))
        "I": begin
          void'($sscanf(line, "I %h %h %h %h", insn, first, second, frm));
          where = $sformatf("replay instruction %0d (%08h)", count, insn);
          count++;
          resp = run(insn, first, second, frm);
          if (resp.trap)
            fail($sformatf("%s: model traps with cause %0d, Spike retired it", where, resp.cause));
        end
        "V": begin
          void'($sscanf(line, "V %d %h", number, value));
          if (model.vreg[number] != value)
            fail($sformatf("%s: v%0d model %h Spike %h", where, number, model.vreg[number], value));
        end
        "X": begin
          void'($sscanf(line, "X %h", first));
          if (resp.scalar != first)
            fail($sformatf("%s: scalar model %h Spike %h", where, resp.scalar, first));
        end
        "S": begin
          void'($sscanf(line, "S %h %d %h", first, size, second));
          for (int b = 0; b < size; b++) model.mem[first[47:0]+48'(b)] = second[8*b+:8];
        end
        "F": begin
          void'($sscanf(line, "F %h %h %d", first, second, logged));
          if ((first[4:0] | resp.fflags) != second[4:0] || (resp.fflags != 0) != (logged != 0))
            fail($sformatf("%s: fflags model %b, Spike %b before and %b after", where,
                           resp.fflags, first[4:0], second[4:0]));
        end
        default: ;
      endcase
      if (errors > 20) break;
    end
    $fclose(fd);
    if (count == 0) fail("replay holds no instruction");
    $display("checked %0d instructions against Spike", count);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tree";
    errors = 0;
    model = new();
    case (test_name)
      "tree": test_tree();
      "spike": test_spike();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", first_error, errors);
      $fatal(1);
    end
  end

endmodule
