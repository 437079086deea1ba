// Self-test of the reference model on hand-computed cases
module tb_ref;
  import mvu_pkg::*;
  import mvu_ref_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 100000;

  // Encodings
  localparam bit [2:0] E8 = 3'd0;
  localparam bit [2:0] E16 = 3'd1;
  localparam bit [2:0] E32 = 3'd2;
  localparam bit [2:0] E64 = 3'd3;
  localparam bit [2:0] M1 = 3'd0;
  localparam bit [2:0] M2 = 3'd1;
  localparam bit [2:0] M4 = 3'd2;
  localparam bit [2:0] M8 = 3'd3;
  localparam bit [2:0] MF8 = 3'd5;
  localparam bit [2:0] MF4 = 3'd6;
  localparam bit [2:0] MF2 = 3'd7;

  localparam bit [2:0] IVV = 3'd0;
  localparam bit [2:0] FVV = 3'd1;
  localparam bit [2:0] MVV = 3'd2;
  localparam bit [2:0] IVI = 3'd3;
  localparam bit [2:0] IVX = 3'd4;
  localparam bit [2:0] FVF = 3'd5;
  localparam bit [2:0] MVX = 3'd6;

  mvu_ref model;
  string test_name;
  int seed;
  int errors;
  string first_error;
  bit clk;
  int cycles;

  // ------------------------------------------------------------------
  // Instruction builders

  function automatic bit [10:0] vtypei(bit [2:0] sew, bit [2:0] lmul, bit ta = 0, bit ma = 0);
    return {3'd0, ma, ta, sew, lmul};
  endfunction

  function automatic bit [31:0] vsetvli(bit [4:0] rd, bit [4:0] rs1, bit [10:0] type_imm);
    return {1'b0, type_imm, rs1, 3'b111, rd, 7'h57};
  endfunction

  function automatic bit [31:0] vsetivli(bit [4:0] rd, bit [4:0] avl, bit [9:0] type_imm);
    return {2'b11, type_imm, avl, 3'b111, rd, 7'h57};
  endfunction

  function automatic bit [31:0] vsetvl(bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return {7'b100_0000, rs2, rs1, 3'b111, rd, 7'h57};
  endfunction

  function automatic bit [31:0] opv(bit [5:0] funct6, bit vm, bit [4:0] vs2, bit [4:0] vs1,
                                    bit [2:0] funct3, bit [4:0] vd);
    return {funct6, vm, vs2, vs1, funct3, vd, 7'h57};
  endfunction

  function automatic bit [31:0] vload(bit [2:0] width, bit [4:0] vd, bit vm = 1,
                                      bit [4:0] lumop = 5'd0, bit [2:0] nf = 3'd0,
                                      bit [1:0] mop = 2'd0, bit mew = 1'b0);
    return {nf, mew, mop, vm, lumop, 5'd10, width, vd, 7'h07};
  endfunction

  function automatic bit [31:0] vstore(bit [2:0] width, bit [4:0] vs3, bit vm = 1,
                                       bit [4:0] sumop = 5'd0, bit [2:0] nf = 3'd0);
    return {nf, 1'b0, 2'd0, vm, sumop, 5'd10, width, vs3, 7'h27};
  endfunction

  function automatic bit [31:0] csr_insn(bit [11:0] csr, bit [2:0] funct3, bit [4:0] rs1,
                                         bit [4:0] rd = 5'd1);
    return {csr, rs1, funct3, rd, 7'h73};
  endfunction

  // ------------------------------------------------------------------
  // Checks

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

  function automatic void expect_retire(string name, ref_resp_t resp, int vl,
                                        bit [63:0] scalar = 0);
    if (resp.trap) fail($sformatf("%s: trap cause %0d, expected retire", name, resp.cause));
    else if (int'(resp.vl) != vl) fail($sformatf("%s: vl %0d, expected %0d", name, resp.vl, vl));
    else if (resp.scalar != scalar)
      fail($sformatf("%s: scalar %h, expected %h", name, resp.scalar, scalar));
    else if (resp.vstart != 0 || model.vstart != 0)
      fail($sformatf("%s: vstart %0d after retire", name, model.vstart));
  endfunction

  function automatic void expect_trap(string name, ref_resp_t resp, cause_e cause, bit [63:0] tval,
                                      int vstart);
    if (!resp.trap) fail($sformatf("%s: retired, expected trap %0d", name, cause));
    else if (resp.cause != cause)
      fail($sformatf("%s: cause %0d, expected %0d", name, resp.cause, cause));
    else if (resp.tval != tval) fail($sformatf("%s: tval %h, expected %h", name, resp.tval, tval));
    else if (int'(resp.vstart) != vstart || int'(model.vstart) != vstart)
      fail($sformatf("%s: vstart %0d, expected %0d", name, resp.vstart, vstart));
  endfunction

  function automatic void expect_illegal(string name, bit [31:0] insn, bit [63:0] rs1 = 0,
                                         bit [2:0] frm = 3'd0);
    ref_resp_t resp = run(insn, rs1, 0, frm);
    expect_trap(name, resp, CAUSE_ILLEGAL_INSN, {32'd0, insn}, int'(model.vstart));
  endfunction

  function automatic void expect_value(string name, bit [63:0] seen, bit [63:0] expected);
    if (seen !== expected) fail($sformatf("%s: %h, expected %h", name, seen, expected));
  endfunction

  function automatic void expect_elem(string name, int vreg, int index, int width,
                                      bit [63:0] expected);
    expect_value($sformatf("%s v%0d[%0d]", name, vreg, index), model.read_elem(vreg, index, width),
                 expected);
  endfunction

  function automatic void set_vtype(bit [2:0] sew, bit [2:0] lmul, int vl);
    ref_resp_t resp = run(vsetvli(5'd1, 5'd10, vtypei(sew, lmul)), 64'(vl));
    if (resp.trap || int'(model.vl) != vl) fail($sformatf("set_vtype to vl %0d failed", vl));
  endfunction

  function automatic void fill(int vreg, int count, int width, bit [63:0] start, bit [63:0] step);
    for (int i = 0; i < count; i++) model.write_elem(vreg, i, width, start + 64'(i) * step);
  endfunction

  // ------------------------------------------------------------------
  // vset* results

  task automatic test_vset();
    ref_resp_t resp;

    expect_value("reset vtype", model.vtype, 64'h8000_0000_0000_0000);
    expect_value("reset vl", 64'(model.vl), 0);

    resp = run(vsetvli(5'd5, 5'd10, vtypei(E8, M1)), 100);
    expect_retire("e8m1 avl 100", resp, 64, 64);
    expect_value("e8m1 vtype", model.vtype, 64'h0);

    resp = run(vsetvli(5'd5, 5'd10, vtypei(E32, M2, 1, 1)), 20);
    expect_retire("e32m2 avl 20", resp, 20, 20);
    expect_value("e32m2 ta ma vtype", model.vtype, 64'hd1);

    resp = run(vsetvli(5'd1, 5'd0, vtypei(E16, M4)), 3);
    expect_retire("rs1 x0 gives vlmax", resp, 128, 128);

    // x0, x0 keeps vl only while VLMAX stays
    resp = run(vsetvli(5'd0, 5'd0, vtypei(E8, M2)), 0);
    expect_retire("x0 x0 same vlmax", resp, 128, 128);
    expect_value("x0 x0 same vlmax vtype", model.vtype, 64'h1);
    resp = run(vsetvli(5'd0, 5'd0, vtypei(E64, M2)), 0);
    expect_retire("x0 x0 new vlmax", resp, 0, 0);
    expect_value("x0 x0 new vlmax vill", model.vtype, 64'h8000_0000_0000_0000);

    resp = run(vsetivli(5'd1, 5'd31, 10'(vtypei(E8, MF8))));
    expect_retire("vsetivli e8 mf8", resp, 8, 8);
    resp = run(vsetivli(5'd0, 5'd3, 10'(vtypei(E8, MF8))));
    expect_retire("vsetivli rd x0", resp, 3, 3);

    // SEW above LMUL * ELEN, reserved LMUL, SEW and upper bits
    resp = run(vsetivli(5'd1, 5'd4, 10'(vtypei(E16, MF8))));
    expect_retire("e16 mf8 vill", resp, 0, 0);
    expect_value("e16 mf8 vtype", model.vtype, 64'h8000_0000_0000_0000);
    resp = run(vsetivli(5'd1, 5'd4, 10'(vtypei(E64, MF2))));
    expect_retire("e64 mf2 vill", resp, 0, 0);
    resp = run(vsetivli(5'd1, 5'd31, 10'(vtypei(E32, MF2))));
    expect_retire("e32 mf2", resp, 8, 8);
    resp = run(vsetivli(5'd1, 5'd4, 10'(vtypei(E8, 3'd4))));
    expect_retire("lmul reserved", resp, 0, 0);
    resp = run(vsetvl(5'd1, 5'd10, 5'd11), 5, 64'h20);
    expect_retire("sew reserved", resp, 0, 0);
    resp = run(vsetvl(5'd1, 5'd10, 5'd11), 5, 64'h100);
    expect_retire("vtype bit 8", resp, 0, 0);
    resp = run(vsetvli(5'd1, 5'd10, 11'h400), 5);
    expect_retire("vtype bit 10", resp, 0, 0);
    resp = run(vsetvl(5'd1, 5'd10, 5'd11), 1000, 64'h3);
    expect_retire("vsetvl e8 m8", resp, 512, 512);
    resp = run(vsetvl(5'd1, 5'd10, 5'd11), 64'hffff_ffff_ffff_ffff, 64'h1b);
    expect_retire("vsetvl e64 m8 large avl", resp, 64, 64);

    // vset clears vstart
    resp = run(csr_insn(CSR_VSTART, 3'b101, 5'd7));
    resp = run(vsetivli(5'd1, 5'd2, 10'(vtypei(E8, M1))));
    expect_retire("vset clears vstart", resp, 2, 2);
  endtask

  // ------------------------------------------------------------------
  // Vector CSRs through Zicsr

  task automatic test_csr();
    ref_resp_t resp;

    set_vtype(E16, M2, 33);
    resp = run(csr_insn(CSR_VXRM, 3'b101, 5'd2));
    expect_retire("csrrwi vxrm", resp, 33, 0);
    resp = run(csr_insn(CSR_VCSR, 3'b010, 5'd0));
    expect_retire("read vcsr", resp, 33, 4);
    resp = run(csr_insn(CSR_VCSR, 3'b001, 5'd10), 64'hf);
    expect_retire("csrrw vcsr", resp, 33, 4);
    expect_value("vcsr write vxrm", 64'(model.vxrm), 3);
    expect_value("vcsr write vxsat", 64'(model.vxsat), 1);
    resp = run(csr_insn(CSR_VXSAT, 3'b111, 5'd1));
    expect_retire("csrrci vxsat", resp, 33, 1);
    resp = run(csr_insn(CSR_VCSR, 3'b011, 5'd10), 64'h4);
    expect_retire("csrrc vcsr", resp, 33, 6);
    resp = run(csr_insn(CSR_VXRM, 3'b010, 5'd0));
    expect_retire("read vxrm", resp, 33, 1);

    resp = run(csr_insn(CSR_VL, 3'b010, 5'd0));
    expect_retire("read vl", resp, 33, 33);
    resp = run(csr_insn(CSR_VTYPE, 3'b110, 5'd0));
    expect_retire("csrrsi vtype 0", resp, 33, 64'h9);
    resp = run(csr_insn(CSR_VLENB, 3'b010, 5'd0));
    expect_retire("read vlenb", resp, 33, 64);
    expect_illegal("csrrs vl x1", csr_insn(CSR_VL, 3'b010, 5'd1), 0);
    expect_illegal("csrrw vlenb x0", csr_insn(CSR_VLENB, 3'b001, 5'd0));
    expect_illegal("csrrwi vtype", csr_insn(CSR_VTYPE, 3'b101, 5'd0));
    expect_illegal("not a vector csr", csr_insn(12'h001, 3'b010, 5'd0));

    // vstart keeps the low log2(VLEN) bits and blocks arithmetic
    resp = run(csr_insn(CSR_VSTART, 3'b001, 5'd10), 64'h7ff);
    expect_value("vstart write", 64'(model.vstart), 511);
    expect_value("csrrw vstart old", resp.scalar, 0);
    expect_illegal("vadd with vstart", opv(6'b000000, 1, 5'd2, 5'd6, IVV, 5'd4));
    expect_value("vstart kept by illegal", 64'(model.vstart), 511);
    resp = run(csr_insn(CSR_VSTART, 3'b111, 5'd31));
    expect_value("csrrci vstart old", resp.scalar, 511);
    expect_value("csrrci vstart", 64'(model.vstart), 480);
    resp = run(csr_insn(CSR_VSTART, 3'b101, 5'd0));
    resp = run(opv(6'b000000, 1, 5'd2, 5'd6, IVV, 5'd4));
    expect_retire("vadd after vstart cleared", resp, 33, 0);
  endtask

  // ------------------------------------------------------------------
  // Legality

  task automatic test_legal();
    ref_resp_t resp;

    // vill
    void'(run(vsetivli(5'd1, 5'd4, 10'(vtypei(E16, MF8)))));
    expect_illegal("vadd with vill", opv(6'b000000, 1, 5'd2, 5'd3, IVV, 5'd4));
    expect_illegal("vle8 with vill", vload(3'd0, 5'd4));
    expect_illegal("vmv1r with vill", opv(6'b100111, 1, 5'd2, 5'd0, IVI, 5'd4));
    model.mem[48'h0] = 8'h11;
    model.map_page(64'h0, 48'h0, 1'b0, TLB_OK);
    resp = run(vload(3'd0, 5'd4, 1, 5'd8, 3'd1), 64'h0);
    expect_retire("vl2re8 with vill", resp, 0, 0);

    // Register group alignment and v0 as masked destination
    set_vtype(E32, M2, 16);
    expect_illegal("vd odd at m2", opv(6'b000000, 1, 5'd2, 5'd4, IVV, 5'd1));
    expect_illegal("vs2 odd at m2", opv(6'b000000, 1, 5'd3, 5'd4, IVV, 5'd2));
    expect_illegal("vs1 odd at m2", opv(6'b000000, 1, 5'd2, 5'd5, IVV, 5'd6));
    resp = run(opv(6'b000000, 1, 5'd2, 5'd1, IVX, 5'd6));
    expect_retire("vadd.vx rs1 field odd", resp, 16);
    expect_illegal("masked vd v0", opv(6'b000000, 0, 5'd2, 5'd4, IVV, 5'd0));
    expect_illegal("vadc vd v0", opv(6'b010000, 0, 5'd2, 5'd4, IVV, 5'd0));
    expect_illegal("vmerge vd v0", opv(6'b010111, 0, 5'd2, 5'd4, IVV, 5'd0));
    resp = run(opv(6'b010001, 0, 5'd2, 5'd4, IVV, 5'd0));
    expect_retire("vmadc.vvm vd v0", resp, 16);
    resp = run(opv(6'b011000, 0, 5'd2, 5'd4, IVV, 5'd0));
    expect_retire("masked compare vd v0", resp, 16);

    // Mask destination overlapping a wider source group
    expect_illegal("vmseq vd in vs2 group", opv(6'b011000, 1, 5'd2, 5'd4, IVV, 5'd3));
    resp = run(opv(6'b011000, 1, 5'd2, 5'd4, IVV, 5'd2));
    expect_retire("vmseq vd is vs2", resp, 16);

    // Widening and narrowing overlap
    set_vtype(E16, M1, 8);
    expect_illegal("vwadd vd low part of vs2", opv(6'b110001, 1, 5'd2, 5'd4, MVV, 5'd2));
    resp = run(opv(6'b110001, 1, 5'd3, 5'd4, MVV, 5'd2));
    expect_retire("vwadd vs2 in high part", resp, 8);
    expect_illegal("vwadd vd odd", opv(6'b110001, 1, 5'd3, 5'd4, MVV, 5'd3));
    expect_illegal("vwadd.wv vs2 odd", opv(6'b110101, 1, 5'd3, 5'd4, MVV, 5'd6));
    resp = run(opv(6'b101100, 1, 5'd2, 5'd0, IVI, 5'd2));
    expect_retire("vnsrl vd is vs2", resp, 8);
    expect_illegal("vnsrl vd high part of vs2", opv(6'b101100, 1, 5'd2, 5'd0, IVI, 5'd3));
    expect_illegal("vzext vd is vs2", opv(6'b010010, 1, 5'd2, 5'd6, MVV, 5'd2));
    set_vtype(E64, M1, 8);
    expect_illegal("vwadd at e64", opv(6'b110001, 1, 5'd2, 5'd4, MVV, 5'd6));
    expect_illegal("vnsrl at e64", opv(6'b101100, 1, 5'd2, 5'd0, IVI, 5'd6));
    set_vtype(E16, M1, 8);
    expect_illegal("vzext.vf4 at e16", opv(6'b010010, 1, 5'd2, 5'd4, MVV, 5'd6));
    set_vtype(E32, M8, 8);
    expect_illegal("vwadd at m8", opv(6'b110001, 1, 5'd8, 5'd16, MVV, 5'd0));
    set_vtype(E32, MF2, 8);
    resp = run(opv(6'b010010, 1, 5'd2, 5'd7, MVV, 5'd3));
    expect_retire("vsext.vf2 at mf2", resp, 8);
    set_vtype(E64, M1, 8);
    resp = run(opv(6'b010010, 1, 5'd2, 5'd3, MVV, 5'd4));
    expect_retire("vsext.vf8 at m1", resp, 8);

    // Encodings that do not exist
    expect_illegal("vmv.v.v vs2 not 0", opv(6'b010111, 1, 5'd1, 5'd4, IVV, 5'd6));
    expect_illegal("vadc vm 1", opv(6'b010000, 1, 5'd2, 5'd4, IVV, 5'd6));
    expect_illegal("vsub.vi", opv(6'b000010, 1, 5'd2, 5'd4, IVI, 5'd6));
    expect_illegal("vmv3r", opv(6'b100111, 1, 5'd2, 5'd2, IVI, 5'd4));
    expect_illegal("vmv4r misaligned", opv(6'b100111, 1, 5'd4, 5'd3, IVI, 5'd2));
    expect_illegal("funct6 000001 opivv", opv(6'b000001, 1, 5'd2, 5'd4, IVV, 5'd6));
    expect_illegal("vset reserved form", {7'b100_0001, 5'd0, 5'd10, 3'b111, 5'd1, 7'h57});

    // FP forms in the integer ALU
    set_vtype(E8, M1, 8);
    expect_illegal("vfmv.v.f at e8", opv(6'b010111, 1, 5'd0, 5'd1, FVF, 5'd4));
    set_vtype(E16, M1, 8);
    resp = run(opv(6'b010111, 1, 5'd0, 5'd1, FVF, 5'd4), 64'hffff_ffff_ffff_3c00, 0, 3'd4);
    expect_retire("vfmv.v.f at e16", resp, 8);
    expect_illegal("vfmv.v.f frm 5", opv(6'b010111, 1, 5'd0, 5'd1, FVF, 5'd4), 0, 3'd5);
    expect_illegal("vfmv.v.f frm 7", opv(6'b010111, 1, 5'd0, 5'd1, FVF, 5'd4), 0, 3'd7);

    // Legality without execution
    begin
      ref_insn_t d = model.decode(opv(6'b100001, 1, 5'd2, 5'd4, IVV, 5'd6));
      if (!model.legal_arith(d, 3'd0)) fail("vsadd must be legal");
      d = model.decode(vload(3'd0, 5'd4, 1, 5'd0, 3'd1));
      if (!model.legal_mem(d)) fail("vlseg2e8 must be legal");
      d = model.decode(vload(3'd0, 5'd28, 1, 5'd0, 3'd7));
      if (model.legal_mem(d)) fail("vlseg8e8 from v28 runs past v31");
    end

    // Memory encodings and EMUL
    expect_illegal("mew set", vload(3'd0, 5'd4, 1, 5'd0, 3'd0, 2'd0, 1'b1));
    expect_illegal("vlm nf 1", vload(3'd0, 5'd4, 1, 5'd11, 3'd1));
    expect_illegal("vlm width 16", vload(3'd5, 5'd4, 1, 5'd11));
    expect_illegal("vl3re8", vload(3'd0, 5'd4, 1, 5'd8, 3'd2));
    expect_illegal("vl2re8 odd vd", vload(3'd0, 5'd5, 1, 5'd8, 3'd1));
    expect_illegal("vs1r width 32", vstore(3'd6, 5'd4, 1, 5'd8));
    expect_illegal("vse ff", vstore(3'd0, 5'd4, 1, 5'd16));
    expect_illegal("masked vle vd v0", vload(3'd0, 5'd0, 0));
    set_vtype(E8, M8, 8);
    expect_illegal("vle64 at e8 m8", vload(3'd7, 5'd8));
    expect_illegal("vle16 at e8 m8", vload(3'd5, 5'd8));
    set_vtype(E8, M4, 8);
    expect_illegal("vle16 emul 8 vd 4", vload(3'd5, 5'd4));
    resp = run(vload(3'd5, 5'd8), 64'h0);
    expect_retire("vle16 emul 8 vd 8", resp, 8);
    set_vtype(E64, M1, 1);
    resp = run(vload(3'd0, 5'd3), 64'h0);
    expect_retire("vle8 emul 1/8", resp, 1);
    resp = run(vstore(3'd0, 5'd0, 0), 64'h0);
    expect_retire("masked vse vs3 v0", resp, 1);
  endtask

  // ------------------------------------------------------------------
  // Integer results at every SEW

  task automatic test_int();
    ref_resp_t resp;

    // e8
    set_vtype(E8, M1, 64);
    fill(2, 64, 8, 0, 1);
    fill(3, 64, 8, 200, 0);
    resp = run(opv(6'b000000, 1, 5'd2, 5'd3, IVV, 5'd4));
    expect_retire("vadd.vv e8", resp, 64);
    expect_elem("vadd.vv e8", 4, 0, 8, 200);
    expect_elem("vadd.vv e8", 4, 55, 8, 255);
    expect_elem("vadd.vv e8", 4, 56, 8, 0);
    expect_elem("vadd.vv e8", 4, 63, 8, 7);
    void'(run(opv(6'b000010, 1, 5'd2, 5'd10, IVX, 5'd5), 64'h1_0000_0005));
    expect_elem("vsub.vx e8", 5, 0, 8, 251);
    expect_elem("vsub.vx e8", 5, 10, 8, 5);
    void'(run(opv(6'b000011, 1, 5'd2, 5'h1d, IVI, 5'd6)));
    expect_elem("vrsub.vi e8", 6, 0, 8, 253);
    expect_elem("vrsub.vi e8", 6, 1, 8, 252);
    void'(run(opv(6'b000101, 1, 5'd2, 5'd3, IVV, 5'd7)));
    expect_elem("vmin.vv e8", 7, 10, 8, 200);
    void'(run(opv(6'b000100, 1, 5'd2, 5'd3, IVV, 5'd7)));
    expect_elem("vminu.vv e8", 7, 10, 8, 10);
    void'(run(opv(6'b000111, 1, 5'd2, 5'd10, IVX, 5'd7), 64'hff));
    expect_elem("vmax.vx e8", 7, 0, 8, 0);
    expect_elem("vmax.vx e8", 7, 3, 8, 3);
    void'(run(opv(6'b001011, 1, 5'd2, 5'h0f, IVI, 5'd8)));
    expect_elem("vxor.vi e8", 8, 5, 8, 10);
    void'(run(opv(6'b101001, 1, 5'd3, 5'd3, IVI, 5'd9)));
    expect_elem("vsra.vi e8", 9, 0, 8, 8'hf9);
    void'(run(opv(6'b101000, 1, 5'd3, 5'd10, IVX, 5'd9), 64'd11));
    expect_elem("vsrl.vx e8 shift masked", 9, 0, 8, 8'h19);

    // Compares write mask bits
    void'(run(opv(6'b011111, 1, 5'd2, 5'd5, IVI, 5'd12)));
    expect_value("vmsgt.vi e8", 64'(model.vreg[12][63:0]), 64'hffff_ffff_ffff_ffc0);
    void'(run(opv(6'b011110, 1, 5'd2, 5'h1f, IVI, 5'd12)));
    expect_value("vmsgtu.vi -1", 64'(model.vreg[12][63:0]), 64'h0);
    void'(run(opv(6'b011100, 1, 5'd2, 5'h1f, IVI, 5'd12)));
    expect_value("vmsleu.vi -1", 64'(model.vreg[12][63:0]), 64'hffff_ffff_ffff_ffff);
    void'(run(opv(6'b011011, 1, 5'd3, 5'd2, IVV, 5'd12)));
    expect_value("vmslt.vv e8", 64'(model.vreg[12][63:0]), 64'hffff_ffff_ffff_ffff);
    void'(run(opv(6'b011010, 1, 5'd3, 5'd2, IVV, 5'd12)));
    expect_value("vmsltu.vv e8", 64'(model.vreg[12][63:0]), 64'h0);

    // Carry forms, v0 as carry in
    model.vreg[0] = '0;
    model.vreg[0][1] = 1'b1;
    model.vreg[0][60] = 1'b1;
    void'(run(opv(6'b010000, 0, 5'd2, 5'd3, IVV, 5'd13)));
    expect_elem("vadc.vvm", 13, 0, 8, 200);
    expect_elem("vadc.vvm", 13, 1, 8, 202);
    expect_elem("vadc.vvm", 13, 60, 8, 5);
    void'(run(opv(6'b010001, 0, 5'd2, 5'd3, IVV, 5'd14)));
    expect_value("vmadc.vvm", 64'(model.vreg[14][63:0]), 64'hff00_0000_0000_0000);
    model.vreg[0][55] = 1'b1;
    void'(run(opv(6'b010001, 0, 5'd2, 5'd3, IVV, 5'd14)));
    expect_value("vmadc.vvm carry 55", 64'(model.vreg[14][63:0]), 64'hff80_0000_0000_0000);
    void'(run(opv(6'b010001, 1, 5'd2, 5'd3, IVV, 5'd14)));
    expect_value("vmadc.vv", 64'(model.vreg[14][63:0]), 64'hff00_0000_0000_0000);
    void'(run(opv(6'b010010, 0, 5'd2, 5'd10, IVX, 5'd13), 64'd5));
    expect_elem("vsbc.vxm", 13, 1, 8, 8'hfb);
    expect_elem("vsbc.vxm", 13, 6, 8, 1);
    void'(run(opv(6'b010011, 0, 5'd2, 5'd10, IVX, 5'd14), 64'd5));
    expect_value("vmsbc.vxm", 64'(model.vreg[14][63:0]), 64'h0000_0000_0000_001f);

    // Merge and moves
    model.vreg[0] = '0;
    model.vreg[0][3:0] = 4'b1010;
    void'(run(opv(6'b010111, 0, 5'd2, 5'h10, IVI, 5'd15)));
    expect_elem("vmerge.vim", 15, 0, 8, 0);
    expect_elem("vmerge.vim", 15, 1, 8, 8'hf0);
    expect_elem("vmerge.vim", 15, 63, 8, 63);
    void'(run(opv(6'b010111, 1, 5'd0, 5'd10, IVX, 5'd15), 64'h1234));
    expect_elem("vmv.v.x e8", 15, 17, 8, 8'h34);

    // e16
    set_vtype(E16, M2, 40);
    fill(16, 64, 16, 16'h8000, 16'h0101);
    fill(18, 64, 16, 16'h0003, 0);
    void'(run(opv(6'b100101, 1, 5'd16, 5'd18, IVV, 5'd20)));
    expect_elem("vsll.vv e16", 20, 0, 16, 0);
    expect_elem("vsll.vv e16", 20, 1, 16, 16'h0808);
    expect_elem("vsll.vv e16", 20, 39, 16, 16'h3938);
    expect_elem("vsll.vv e16 tail", 20, 40, 16, 0);
    void'(run(opv(6'b000101, 1, 5'd16, 5'd18, IVV, 5'd22)));
    expect_elem("vmin.vv e16", 22, 0, 16, 16'h8000);
    expect_elem("vmin.vv e16", 22, 39, 16, 16'ha727);
    void'(run(opv(6'b101001, 1, 5'd16, 5'd4, IVI, 5'd22)));
    expect_elem("vsra.vi e16", 22, 0, 16, 16'hf800);
    expect_elem("vsra.vi e16", 22, 1, 16, 16'hf810);

    // e32 with fractional and grouped LMUL
    set_vtype(E32, M4, 64);
    fill(8, 64, 32, 32'hffff_fff0, 1);
    void'(run(opv(6'b100101, 1, 5'd8, 5'd10, IVX, 5'd12), 64'd33));
    expect_elem("vsll.vx e32", 12, 0, 32, 32'hffff_ffe0);
    expect_elem("vsll.vx e32", 12, 63, 32, 32'h0000_005e);
    void'(run(opv(6'b000000, 1, 5'd8, 5'h10, IVI, 5'd12)));
    expect_elem("vadd.vi e32", 12, 0, 32, 32'hffff_ffe0);
    expect_elem("vadd.vi e32", 12, 40, 32, 32'h0000_0008);

    // e64
    set_vtype(E64, M1, 8);
    fill(1, 8, 64, 64'h8000_0000_0000_0000, 64'h10);
    void'(run(opv(6'b101000, 1, 5'd1, 5'd10, IVX, 5'd2), 64'd65));
    expect_elem("vsrl.vx e64", 2, 0, 64, 64'h4000_0000_0000_0000);
    void'(run(opv(6'b011101, 1, 5'd1, 5'd0, IVI, 5'd3)));
    expect_value("vmsle.vi e64", 64'(model.vreg[3][7:0]), 64'hff);
    void'(run(opv(6'b000110, 1, 5'd1, 5'd10, IVX, 5'd4), 64'h8000_0000_0000_0020));
    expect_elem("vmaxu.vx e64", 4, 0, 64, 64'h8000_0000_0000_0020);
    expect_elem("vmaxu.vx e64", 4, 7, 64, 64'h8000_0000_0000_0070);

    // Widening add and subtract
    set_vtype(E8, M1, 64);
    fill(2, 64, 8, 8'hff, 0);
    fill(3, 64, 8, 8'h80, 0);
    void'(run(opv(6'b110000, 1, 5'd2, 5'd2, MVV, 5'd4)));
    expect_elem("vwaddu.vv", 4, 0, 16, 16'h01fe);
    expect_elem("vwaddu.vv", 4, 63, 16, 16'h01fe);
    void'(run(opv(6'b110001, 1, 5'd2, 5'd3, MVV, 5'd6)));
    expect_elem("vwadd.vv", 6, 5, 16, 16'hff7f);
    void'(run(opv(6'b110011, 1, 5'd3, 5'd10, MVX, 5'd8), 64'h7f));
    expect_elem("vwsub.vx", 8, 0, 16, 16'hff01);
    void'(run(opv(6'b110010, 1, 5'd3, 5'd10, MVX, 5'd8), 64'hff));
    expect_elem("vwsubu.vx", 8, 0, 16, 16'hff81);
    fill(10, 64, 16, 16'h1000, 0);
    void'(run(opv(6'b110111, 1, 5'd10, 5'd3, MVV, 5'd12)));
    expect_elem("vwsub.wv", 12, 0, 16, 16'h1080);
    void'(run(opv(6'b110100, 1, 5'd10, 5'd10, MVX, 5'd12), 64'h1ff));
    expect_elem("vwaddu.wx", 12, 0, 16, 16'h10ff);

    // Narrowing shifts
    fill(16, 64, 16, 16'habcd, 0);
    void'(run(opv(6'b101100, 1, 5'd16, 5'd4, IVI, 5'd20)));
    expect_elem("vnsrl.wi", 20, 0, 8, 8'hbc);
    void'(run(opv(6'b101101, 1, 5'd16, 5'd10, IVX, 5'd20), 64'd28));
    expect_elem("vnsra.wx shift masked", 20, 63, 8, 8'hfa);
    fill(21, 64, 8, 8'd9, 0);
    void'(run(opv(6'b101100, 1, 5'd16, 5'd21, IVV, 5'd22)));
    expect_elem("vnsrl.wv", 22, 1, 8, 8'h55);

    // Extension
    set_vtype(E16, M1, 32);
    fill(2, 64, 8, 8'h80, 1);
    void'(run(opv(6'b010010, 1, 5'd2, 5'd6, MVV, 5'd4)));
    expect_elem("vzext.vf2", 4, 0, 16, 16'h0080);
    expect_elem("vzext.vf2", 4, 31, 16, 16'h009f);
    void'(run(opv(6'b010010, 1, 5'd2, 5'd7, MVV, 5'd4)));
    expect_elem("vsext.vf2", 4, 0, 16, 16'hff80);
    set_vtype(E32, M1, 16);
    void'(run(opv(6'b010010, 1, 5'd2, 5'd5, MVV, 5'd4)));
    expect_elem("vsext.vf4", 4, 15, 32, 32'hffff_ff8f);
    set_vtype(E64, M1, 8);
    void'(run(opv(6'b010010, 1, 5'd2, 5'd3, MVV, 5'd4)));
    expect_elem("vsext.vf8", 4, 7, 64, 64'hffff_ffff_ffff_ff87);
    void'(run(opv(6'b010010, 1, 5'd2, 5'd2, MVV, 5'd4)));
    expect_elem("vzext.vf8", 4, 7, 64, 64'h87);

    // Whole-register move ignores vl
    set_vtype(E8, M1, 1);
    model.vreg[8] = {8{64'h0123_4567_89ab_cdef}};
    model.vreg[9] = {8{64'hfedc_ba98_7654_3210}};
    resp = run(opv(6'b100111, 1, 5'd8, 5'd1, IVI, 5'd2));
    expect_retire("vmv2r.v", resp, 1);
    expect_value("vmv2r.v v2", 64'(model.vreg[2][511:448]), 64'h0123_4567_89ab_cdef);
    expect_value("vmv2r.v v3", 64'(model.vreg[3][511:448]), 64'hfedc_ba98_7654_3210);

    // FP scalar moves, NaN-boxed or not
    set_vtype(E16, M1, 4);
    void'(run(opv(6'b010111, 1, 5'd0, 5'd1, FVF, 5'd6), 64'hffff_ffff_ffff_3c00));
    expect_elem("vfmv.v.f boxed", 6, 3, 16, 16'h3c00);
    void'(run(opv(6'b010111, 1, 5'd0, 5'd1, FVF, 5'd6), 64'h0000_ffff_ffff_3c00));
    expect_elem("vfmv.v.f unboxed", 6, 3, 16, 16'h7e00);
    set_vtype(E32, M1, 4);
    model.vreg[0] = '0;
    model.vreg[0][0] = 1'b1;
    fill(7, 16, 32, 32'h1111_1111, 0);
    void'(run(opv(6'b010111, 0, 5'd7, 5'd1, FVF, 5'd8), 64'hffff_ffff_4049_0fdb));
    expect_elem("vfmerge.vfm", 8, 0, 32, 32'h4049_0fdb);
    expect_elem("vfmerge.vfm", 8, 1, 32, 32'h1111_1111);
    void'(run(opv(6'b010111, 0, 5'd7, 5'd1, FVF, 5'd8), 64'h0000_0000_4049_0fdb));
    expect_elem("vfmerge.vfm unboxed", 8, 0, 32, 32'h7fc0_0000);
    set_vtype(E64, M1, 4);
    void'(run(opv(6'b010111, 1, 5'd0, 5'd1, FVF, 5'd6), 64'h0000_0000_4049_0fdb));
    expect_elem("vfmv.v.f e64", 6, 0, 64, 64'h0000_0000_4049_0fdb);
    expect_value("fp_scalar e64", fp_scalar(64'h1234, 64), 64'h1234);
  endtask

  // ------------------------------------------------------------------
  // Inactive and tail elements stay undisturbed

  task automatic test_mask_tail();
    bit [VLEN-1:0] saved;

    set_vtype(E16, M2, 37);
    for (int r = 4; r < 8; r++) model.vreg[r] = {16{32'hdead_beef}};
    fill(8, 64, 16, 1, 1);
    fill(10, 64, 16, 16'h100, 0);
    model.vreg[0] = '0;
    for (int i = 0; i < 64; i += 3) model.vreg[0][i] = 1'b1;

    void'(run(opv(6'b000000, 0, 5'd8, 5'd10, IVV, 5'd4)));
    for (int i = 0; i < 64; i++) begin
      bit [63:0] expected;
      if (i < 37 && i % 3 == 0) expected = 16'h100 + 16'(i + 1);
      else expected = (i % 2 == 0) ? 16'hbeef : 16'hdead;
      expect_elem("masked vadd", 4, i, 16, expected);
    end
    expect_value("v6 untouched", model.vreg[6][63:0], {2{32'hdead_beef}});

    // Mask destination keeps inactive and tail bits
    model.vreg[12] = {VLEN{1'b1}};
    void'(run(opv(6'b011000, 0, 5'd8, 5'd10, IVV, 5'd12)));
    for (int i = 0; i < 64; i++)
      expect_value($sformatf("masked vmseq bit %0d", i), 64'(model.vreg[12][i]),
                   64'(i % 3 != 0 || i >= 37));

    // Merge writes every body element, tail only stays
    model.vreg[14] = {VLEN{1'b1}};
    model.vreg[15] = {VLEN{1'b1}};
    void'(run(opv(6'b010111, 0, 5'd8, 5'd0, IVI, 5'd14)));
    expect_elem("vmerge body inactive", 14, 1, 16, 2);
    expect_elem("vmerge body active", 14, 3, 16, 0);
    expect_elem("vmerge tail", 14, 37, 16, 16'hffff);

    // vl 0 writes nothing
    void'(run(vsetivli(5'd1, 5'd0, 10'(vtypei(E16, M2)))));
    saved = model.vreg[4];
    void'(run(opv(6'b000000, 1, 5'd8, 5'd10, IVV, 5'd4)));
    expect_value("vl 0 vadd", 64'(model.vreg[4] == saved), 1);
  endtask

  // ------------------------------------------------------------------
  // Unit-stride accesses, traps and fault-only-first

  localparam bit [63:0] PAGE_A = 64'h1000_0000;
  localparam bit [63:0] PAGE_B = 64'h1000_1000;
  localparam bit [63:0] PAGE_HOLE = 64'h1000_2000;
  localparam bit [63:0] PAGE_DENIED = 64'h1000_3000;

  function automatic void map_memory();
    model.map_page(PAGE_A, 48'h8000_0000, 1'b0, TLB_OK);
    model.map_page(PAGE_B, 48'h9000_0000, 1'b0, TLB_OK);
    model.map_page(PAGE_DENIED, 48'ha000_0000, 1'b0, TLB_ACCESS_FAULT);
    for (int k = 0; k < 4096; k++) begin
      model.mem[48'h8000_0000+48'(k)] = 8'(k);
      model.mem[48'h9000_0000+48'(k)] = 8'(k + 8'h80);
    end
  endfunction

  task automatic test_load();
    ref_resp_t resp;
    bit [PADDR_W-1:0] paddr;
    tlb_status_e status;

    map_memory();
    if (!model.translate(PAGE_B + 64'h123, 1'b0, paddr, status) || paddr != 48'h9000_0123)
      fail("translate 4 KiB page");
    if (model.translate(PAGE_HOLE, 1'b0, paddr, status) || status != TLB_PAGE_FAULT)
      fail("translate unmapped page");

    // Across a page boundary, tail left alone
    set_vtype(E32, M1, 12);
    model.vreg[8] = {VLEN{1'b1}};
    resp = run(vload(3'd6, 5'd8), PAGE_A + 64'hff0);
    expect_retire("vle32 across pages", resp, 12);
    expect_elem("vle32", 8, 0, 32, 32'hf3f2_f1f0);
    expect_elem("vle32", 8, 3, 32, 32'hfffe_fdfc);
    expect_elem("vle32", 8, 4, 32, 32'h8382_8180);
    expect_elem("vle32", 8, 11, 32, 32'h9f9e_9d9c);
    expect_elem("vle32 tail", 8, 12, 32, 32'hffff_ffff);

    // Page fault at element 2, elements below written
    model.vreg[9] = '0;
    resp = run(vload(3'd6, 5'd9), PAGE_B + 64'hff8);
    expect_trap("vle32 page fault", resp, CAUSE_LD_PAGE, PAGE_HOLE, 2);
    expect_elem("vle32 before fault", 9, 1, 32, 32'h7f7e_7d7c);
    expect_elem("vle32 at fault", 9, 2, 32, 0);

    // Resume from vstart 2 once the page is there
    model.map_page(PAGE_HOLE, 48'hb000_0000, 1'b0, TLB_OK);
    model.mem[48'hb000_0000] = 8'h55;
    model.mem[48'h9000_0ff8] = 8'h00;
    resp = run(vload(3'd6, 5'd9), PAGE_B + 64'hff8);
    expect_retire("vle32 resumed", resp, 12);
    expect_elem("vle32 resumed keeps element 0", 9, 0, 32, 32'h7b7a_7978);
    expect_elem("vle32 resumed element 2", 9, 2, 32, 32'h0000_0055);
    model.pages.delete(PAGE_HOLE[63:12]);

    // Misaligned comes before translation
    resp = run(vload(3'd6, 5'd9), PAGE_HOLE - 64'h2);
    expect_trap("vle32 misaligned", resp, CAUSE_LD_MISALIGN, PAGE_HOLE - 64'h2, 0);
    void'(run(csr_insn(CSR_VSTART, 3'b101, 5'd0)));
    resp = run(vload(3'd6, 5'd9), PAGE_DENIED);
    expect_trap("vle32 access fault", resp, CAUSE_LD_ACCESS, PAGE_DENIED, 0);
    void'(run(csr_insn(CSR_VSTART, 3'b101, 5'd0)));

    // Masked-off elements are never accessed
    set_vtype(E64, M1, 4);
    model.vreg[0] = '0;
    model.vreg[0][1:0] = 2'b11;
    model.vreg[10] = '0;
    resp = run(vload(3'd7, 5'd10, 0), PAGE_B + 64'hff0);
    expect_retire("masked vle64 over hole", resp, 4);
    expect_elem("masked vle64", 10, 1, 64, 64'h7f7e_7d7c_7b7a_7900);
    model.vreg[0][3] = 1'b1;
    resp = run(vload(3'd7, 5'd10, 0), PAGE_B + 64'hff0);
    expect_trap("masked vle64 element 3", resp, CAUSE_LD_PAGE, PAGE_HOLE + 64'h8, 3);
    void'(run(csr_insn(CSR_VSTART, 3'b101, 5'd0)));

    // Fault-only-first trims vl past element 0
    set_vtype(E32, M1, 8);
    resp = run(vload(3'd6, 5'd11, 1, 5'd16), PAGE_B + 64'hff8);
    expect_retire("vle32ff trims at 2", resp, 2);
    resp = run(vload(3'd6, 5'd11, 1, 5'd16), PAGE_HOLE);
    expect_trap("vle32ff element 0", resp, CAUSE_LD_PAGE, PAGE_HOLE, 0);
    expect_value("vle32ff element 0 keeps vl", 64'(model.vl), 2);
    set_vtype(E32, M1, 8);
    resp = run(vload(3'd6, 5'd11, 1, 5'd16), PAGE_HOLE - 64'h2);
    expect_trap("vle32ff misaligned element 0", resp, CAUSE_LD_MISALIGN, PAGE_HOLE - 64'h2, 0);
    resp = run(csr_insn(CSR_VSTART, 3'b101, 5'd3));
    resp = run(vload(3'd6, 5'd11, 1, 5'd16), PAGE_B + 64'hff4);
    expect_retire("vle32ff at vstart 3", resp, 3);
    set_vtype(E32, M1, 8);
    model.vreg[0] = '0;
    model.vreg[0][7:5] = 3'b111;
    resp = run(vload(3'd6, 5'd11, 0, 5'd16), PAGE_B + 64'hfec);
    expect_retire("vle32ff masked, fault at 5", resp, 5);
    resp = run(vload(3'd6, 5'd11, 1, 5'd16), PAGE_A);
    expect_retire("vle32ff no fault", resp, 5);

    // Mask load covers ceil(vl / 8) bytes
    set_vtype(E8, M1, 20);
    model.vreg[1] = {VLEN{1'b1}};
    resp = run(vload(3'd0, 5'd1, 1, 5'd11), PAGE_A + 64'h10);
    expect_retire("vlm.v", resp, 20);
    expect_value("vlm.v bytes", 64'(model.vreg[1][31:0]), 32'hff12_1110);

    // Whole-register load at EEW 64 ignores vl
    resp = run(vload(3'd7, 5'd2, 1, 5'd8, 3'd1), PAGE_A + 64'h40);
    expect_retire("vl2re64.v", resp, 20);
    expect_elem("vl2re64.v", 2, 15, 64, 64'hbfbe_bdbc_bbba_b9b8);
    resp = run(vload(3'd7, 5'd2, 1, 5'd8, 3'd1), PAGE_B + 64'hfc0);
    expect_trap("vl2re64.v fault", resp, CAUSE_LD_PAGE, PAGE_HOLE, 8);

    // Huge page
    model.map_page(64'h4000_0000, 48'h2_0000_0000, 1'b1, TLB_OK);
    model.mem[48'h2_0012_3450] = 8'h77;
    void'(run(csr_insn(CSR_VSTART, 3'b101, 5'd0)));
    set_vtype(E8, M1, 1);
    resp = run(vload(3'd0, 5'd3), 64'h4012_3450);
    expect_retire("vle8 huge page", resp, 1);
    expect_elem("vle8 huge page", 3, 0, 8, 8'h77);
    if (!model.translate(64'h401f_fff8, 1'b1, paddr, status) || paddr != 48'h2_001f_fff8)
      fail("translate huge page top");
  endtask

  task automatic test_store();
    ref_resp_t resp;

    map_memory();

    set_vtype(E16, M1, 6);
    fill(4, 32, 16, 16'ha000, 16'h0101);
    resp = run(vstore(3'd5, 5'd4), PAGE_A + 64'h100);
    expect_retire("vse16", resp, 6);
    expect_value("vse16 byte 0", 64'(model.mem[48'h8000_0100]), 8'h00);
    expect_value("vse16 byte 1", 64'(model.mem[48'h8000_0101]), 8'ha0);
    expect_value("vse16 byte 11", 64'(model.mem[48'h8000_010b]), 8'ha5);
    expect_value("vse16 past vl", 64'(model.mem[48'h8000_010c]), 8'h0c);

    // Masked store skips inactive elements
    model.vreg[0] = '0;
    model.vreg[0][0] = 1'b1;
    fill(5, 32, 16, 16'h5555, 0);
    resp = run(vstore(3'd5, 5'd5, 0), PAGE_A + 64'h100);
    expect_retire("masked vse16", resp, 6);
    expect_value("masked vse16 active", 64'(model.mem[48'h8000_0100]), 8'h55);
    expect_value("masked vse16 inactive", 64'(model.mem[48'h8000_0102]), 8'h01);

    // Store faults
    resp = run(vstore(3'd5, 5'd4), PAGE_B + 64'hffc);
    expect_trap("vse16 page fault", resp, CAUSE_ST_PAGE, PAGE_HOLE, 2);
    expect_value("vse16 before fault", 64'(model.mem[48'h9000_0fff]), 8'ha1);
    resp = run(vstore(3'd5, 5'd4), PAGE_B + 64'hffc);
    expect_trap("vse16 resume still faults", resp, CAUSE_ST_PAGE, PAGE_HOLE, 2);
    void'(run(csr_insn(CSR_VSTART, 3'b101, 5'd0)));
    resp = run(vstore(3'd5, 5'd4), PAGE_A + 64'h1);
    expect_trap("vse16 misaligned", resp, CAUSE_ST_MISALIGN, PAGE_A + 64'h1, 0);
    void'(run(csr_insn(CSR_VSTART, 3'b101, 5'd0)));
    resp = run(vstore(3'd5, 5'd4), PAGE_DENIED + 64'h10);
    expect_trap("vse16 access fault", resp, CAUSE_ST_ACCESS, PAGE_DENIED + 64'h10, 0);
    void'(run(csr_insn(CSR_VSTART, 3'b101, 5'd0)));

    // Mask store and whole-register store, which works in bytes
    set_vtype(E64, M8, 9);
    model.vreg[6] = '0;
    model.vreg[6][15:0] = 16'hbeef;
    resp = run(vstore(3'd0, 5'd6, 1, 5'd11), PAGE_A + 64'h201);
    expect_retire("vsm.v", resp, 9);
    expect_value("vsm.v byte 0", 64'(model.mem[48'h8000_0201]), 8'hef);
    expect_value("vsm.v byte 1", 64'(model.mem[48'h8000_0202]), 8'hbe);
    expect_value("vsm.v byte 2", 64'(model.mem[48'h8000_0203]), 8'h03);
    model.vreg[7] = {8{64'h0807_0605_0403_0201}};
    resp = run(vstore(3'd0, 5'd7, 1, 5'd8), PAGE_B + 64'hfe1);
    expect_trap("vs1r.v fault in bytes", resp, CAUSE_ST_PAGE, PAGE_HOLE, 31);
    expect_value("vs1r.v byte 30", 64'(model.mem[48'h9000_0fff]), 8'h07);
  endtask


  // ------------------------------------------------------------------
  // Integer multiply, multiply-add and divide

  function automatic void set_vxrm(int mode);
    void'(run(csr_insn(CSR_VXRM, 3'b101, 5'(mode))));
  endfunction

  task automatic test_imul();
    ref_resp_t resp;

    set_vtype(E8, M1, 64);
    fill(2, 64, 8, 0, 1);
    fill(3, 64, 8, 200, 0);
    resp = run(opv(6'b100101, 1, 5'd2, 5'd3, MVV, 5'd4));
    expect_retire("vmul.vv e8", resp, 64);
    expect_elem("vmul.vv e8", 4, 1, 8, 200);
    expect_elem("vmul.vv e8", 4, 2, 8, 144);
    void'(run(opv(6'b100111, 1, 5'd2, 5'd3, MVV, 5'd4)));
    expect_elem("vmulh.vv e8", 4, 0, 8, 0);
    expect_elem("vmulh.vv e8", 4, 1, 8, 8'hff);
    expect_elem("vmulh.vv e8", 4, 10, 8, 8'hfd);
    void'(run(opv(6'b100100, 1, 5'd2, 5'd3, MVV, 5'd4)));
    expect_elem("vmulhu.vv e8", 4, 10, 8, 8'h07);
    void'(run(opv(6'b100110, 1, 5'd3, 5'd2, MVV, 5'd4)));
    expect_elem("vmulhsu.vv e8", 4, 10, 8, 8'hfd);
    void'(run(opv(6'b100110, 1, 5'd2, 5'd3, MVV, 5'd4)));
    expect_elem("vmulhsu.vv e8 unsigned vs1", 4, 10, 8, 8'h07);

    // Division by zero and signed overflow
    void'(run(opv(6'b100000, 1, 5'd2, 5'd10, MVX, 5'd4), 64'h100));
    expect_elem("vdivu.vx by 0 (scalar above SEW)", 4, 9, 8, 8'hff);
    void'(run(opv(6'b100000, 1, 5'd2, 5'd10, MVX, 5'd4), 64'd7));
    expect_elem("vdivu.vx", 4, 20, 8, 2);
    void'(run(opv(6'b100001, 1, 5'd3, 5'd2, MVV, 5'd4)));
    expect_elem("vdiv.vv by 0", 4, 0, 8, 8'hff);
    expect_elem("vdiv.vv", 4, 5, 8, 8'hf5);
    expect_elem("vdiv.vv", 4, 7, 8, 8'hf8);
    void'(run(opv(6'b100011, 1, 5'd3, 5'd2, MVV, 5'd4)));
    expect_elem("vrem.vv by 0", 4, 0, 8, 8'hc8);
    expect_elem("vrem.vv", 4, 5, 8, 8'hff);
    expect_elem("vrem.vv", 4, 10, 8, 8'hfa);
    void'(run(opv(6'b100010, 1, 5'd3, 5'd10, MVX, 5'd4), 64'd0));
    expect_elem("vremu.vx by 0", 4, 3, 8, 8'hc8);
    void'(run(opv(6'b100010, 1, 5'd3, 5'd10, MVX, 5'd4), 64'd7));
    expect_elem("vremu.vx", 4, 3, 8, 4);
    fill(5, 64, 8, 8'h80, 0);
    fill(6, 64, 8, 8'hff, 0);
    void'(run(opv(6'b100001, 1, 5'd5, 5'd6, MVV, 5'd4)));
    expect_elem("vdiv overflow", 4, 0, 8, 8'h80);
    void'(run(opv(6'b100011, 1, 5'd5, 5'd6, MVV, 5'd4)));
    expect_elem("vrem overflow", 4, 0, 8, 0);

    // Multiply-add, vd as an operand
    fill(7, 64, 8, 1, 0);
    void'(run(opv(6'b101101, 1, 5'd3, 5'd2, MVV, 5'd7)));
    expect_elem("vmacc.vv", 7, 1, 8, 8'hc9);
    expect_elem("vmacc.vv", 7, 2, 8, 8'h91);
    fill(7, 64, 8, 1, 0);
    void'(run(opv(6'b101111, 1, 5'd3, 5'd2, MVV, 5'd7)));
    expect_elem("vnmsac.vv", 7, 1, 8, 8'h39);
    fill(7, 64, 8, 3, 0);
    void'(run(opv(6'b101001, 1, 5'd3, 5'd2, MVV, 5'd7)));
    expect_elem("vmadd.vv", 7, 2, 8, 8'hce);
    fill(7, 64, 8, 3, 0);
    void'(run(opv(6'b101011, 1, 5'd3, 5'd2, MVV, 5'd7)));
    expect_elem("vnmsub.vv", 7, 2, 8, 8'hc2);
    fill(7, 64, 8, 3, 0);
    void'(run(opv(6'b101101, 1, 5'd3, 5'd10, MVX, 5'd7), 64'h102));
    expect_elem("vmacc.vx", 7, 0, 8, 8'h93);

    // Masked: inactive elements keep vd
    model.vreg[0] = '0;
    model.vreg[0][1] = 1'b1;
    fill(7, 64, 8, 3, 0);
    void'(run(opv(6'b100101, 0, 5'd2, 5'd3, MVV, 5'd7)));
    expect_elem("masked vmul active", 7, 1, 8, 200);
    expect_elem("masked vmul inactive", 7, 2, 8, 3);

    // e64 high halves and overflow
    set_vtype(E64, M1, 8);
    fill(1, 8, 64, 64'h8000_0000_0000_0000, 0);
    fill(2, 8, 64, 64'hffff_ffff_ffff_ffff, 0);
    void'(run(opv(6'b100111, 1, 5'd1, 5'd1, MVV, 5'd3)));
    expect_elem("vmulh e64 min * min", 3, 0, 64, 64'h4000_0000_0000_0000);
    void'(run(opv(6'b100100, 1, 5'd2, 5'd2, MVV, 5'd3)));
    expect_elem("vmulhu e64", 3, 7, 64, 64'hffff_ffff_ffff_fffe);
    void'(run(opv(6'b100110, 1, 5'd2, 5'd2, MVV, 5'd3)));
    expect_elem("vmulhsu e64", 3, 7, 64, 64'hffff_ffff_ffff_ffff);
    void'(run(opv(6'b100001, 1, 5'd1, 5'd2, MVV, 5'd3)));
    expect_elem("vdiv e64 overflow", 3, 0, 64, 64'h8000_0000_0000_0000);
    void'(run(opv(6'b100011, 1, 5'd1, 5'd2, MVV, 5'd3)));
    expect_elem("vrem e64 overflow", 3, 0, 64, 0);
    void'(run(opv(6'b100001, 1, 5'd1, 5'd10, MVX, 5'd3), 64'd0));
    expect_elem("vdiv e64 by 0", 3, 0, 64, 64'hffff_ffff_ffff_ffff);
    set_vtype(E16, M1, 8);
    void'(run(opv(6'b100000, 1, 5'd1, 5'd10, MVX, 5'd3), 64'h1_0000));
    expect_elem("vdivu e16 by 0", 3, 0, 16, 16'hffff);

    // Widening multiplies and multiply-adds
    set_vtype(E8, M1, 64);
    fill(2, 64, 8, 0, 1);
    fill(3, 64, 8, 200, 0);
    fill(5, 64, 8, 8'h80, 0);
    void'(run(opv(6'b111011, 1, 5'd3, 5'd2, MVV, 5'd8)));
    expect_elem("vwmul.vv", 8, 3, 16, 16'hff58);
    void'(run(opv(6'b111000, 1, 5'd3, 5'd2, MVV, 5'd8)));
    expect_elem("vwmulu.vv", 8, 3, 16, 16'h0258);
    void'(run(opv(6'b111010, 1, 5'd3, 5'd5, MVV, 5'd8)));
    expect_elem("vwmulsu.vv", 8, 0, 16, 16'he400);
    fill(10, 64, 16, 16'h1000, 0);
    void'(run(opv(6'b111101, 1, 5'd3, 5'd2, MVV, 5'd10)));
    expect_elem("vwmacc.vv", 10, 1, 16, 16'h0fc8);
    fill(10, 64, 16, 16'h1000, 0);
    void'(run(opv(6'b111100, 1, 5'd3, 5'd2, MVV, 5'd10)));
    expect_elem("vwmaccu.vv", 10, 1, 16, 16'h10c8);
    fill(10, 64, 16, 16'h1000, 0);
    void'(run(opv(6'b111111, 1, 5'd2, 5'd3, MVV, 5'd10)));
    expect_elem("vwmaccsu.vv", 10, 2, 16, 16'h0f90);
    fill(10, 64, 16, 16'h1000, 0);
    void'(run(opv(6'b111110, 1, 5'd3, 5'd10, MVX, 5'd10), 64'hff));
    expect_elem("vwmaccus.vx", 10, 0, 16, 16'hd838);

    // Legality
    expect_illegal("vwmaccus.vv", opv(6'b111110, 1, 5'd3, 5'd2, MVV, 5'd10));
    expect_illegal("vwmul vd low part of vs2", opv(6'b111011, 1, 5'd8, 5'd2, MVV, 5'd8));
    expect_illegal("vmacc masked vd v0", opv(6'b101101, 0, 5'd3, 5'd2, MVV, 5'd0));
    set_vtype(E64, M1, 8);
    expect_illegal("vwmul at e64", opv(6'b111011, 1, 5'd3, 5'd2, MVV, 5'd8));
    set_vtype(E32, M2, 8);
    expect_illegal("vmadd vd odd at m2", opv(6'b101001, 1, 5'd2, 5'd4, MVV, 5'd3));
    void'(run(csr_insn(CSR_VSTART, 3'b101, 5'd1)));
    expect_illegal("vdiv with vstart", opv(6'b100001, 1, 5'd2, 5'd4, MVV, 5'd6));
    void'(run(csr_insn(CSR_VSTART, 3'b101, 5'd0)));

    // vl 0 writes nothing
    void'(run(vsetivli(5'd1, 5'd0, 10'(vtypei(E8, M1)))));
    model.vreg[4] = {VLEN{1'b1}};
    resp = run(opv(6'b100001, 1, 5'd2, 5'd3, MVV, 5'd4));
    expect_retire("vdiv vl 0", resp, 0);
    expect_value("vdiv vl 0 writes nothing", 64'(model.vreg[4] == {VLEN{1'b1}}), 1);
  endtask

  // ------------------------------------------------------------------
  // Fixed point under every vxrm

  task automatic test_fixed();
    ref_resp_t resp;
    bit [7:0] aaddu[4] = '{8'hff, 8'hfe, 8'hfe, 8'hff};
    bit [7:0] aadd[4] = '{8'hc0, 8'hc0, 8'hbf, 8'hbf};
    bit [7:0] asubu[4] = '{8'hfe, 8'hfe, 8'hfd, 8'hfd};
    bit [7:0] asub[4] = '{8'h81, 8'h80, 8'h80, 8'h81};
    bit [7:0] ssrl[4] = '{8'h10, 8'h10, 8'h0f, 8'h0f};
    bit [7:0] smul[4] = '{8'h29, 8'h28, 8'h28, 8'h29};

    // Saturating add and subtract at both ends
    set_vtype(E8, M1, 4);
    model.write_elem(2, 0, 8, 200);
    model.write_elem(2, 1, 8, 10);
    model.write_elem(2, 2, 8, 8'h7f);
    model.write_elem(2, 3, 8, 8'h80);
    model.write_elem(3, 0, 8, 100);
    model.write_elem(3, 1, 8, 20);
    model.write_elem(3, 2, 8, 1);
    model.write_elem(3, 3, 8, 8'hff);
    resp = run(opv(6'b100000, 1, 5'd2, 5'd3, IVV, 5'd4));
    expect_retire("vsaddu.vv", resp, 4);
    expect_elem("vsaddu.vv sat", 4, 0, 8, 8'hff);
    expect_elem("vsaddu.vv", 4, 1, 8, 30);
    expect_value("vsaddu.vv vxsat response", 64'(resp.vxsat), 1);
    expect_value("vsaddu.vv vxsat csr", 64'(model.vxsat), 1);
    void'(run(csr_insn(CSR_VXSAT, 3'b101, 5'd0)));
    resp = run(opv(6'b100001, 1, 5'd2, 5'd5, IVI, 5'd4));
    expect_elem("vsadd.vi high", 4, 2, 8, 8'h7f);
    expect_elem("vsadd.vi", 4, 3, 8, 8'h85);
    expect_value("vsadd.vi vxsat", 64'(resp.vxsat), 1);
    resp = run(opv(6'b100001, 1, 5'd2, 5'd3, IVV, 5'd4));
    expect_elem("vsadd.vv low", 4, 3, 8, 8'h80);
    resp = run(opv(6'b100011, 1, 5'd2, 5'd10, IVX, 5'd4), 64'h1);
    expect_elem("vssub.vx low", 4, 3, 8, 8'h80);
    expect_value("vssub.vx vxsat", 64'(resp.vxsat), 1);
    resp = run(opv(6'b100010, 1, 5'd2, 5'd10, IVX, 5'd4), 64'd15);
    expect_elem("vssubu.vx sat", 4, 1, 8, 0);
    expect_elem("vssubu.vx", 4, 0, 8, 185);

    // vxsat only from active elements
    void'(run(csr_insn(CSR_VXSAT, 3'b101, 5'd0)));
    model.vreg[0] = '0;
    model.vreg[0][1] = 1'b1;
    resp = run(opv(6'b100000, 0, 5'd2, 5'd3, IVV, 5'd4));
    expect_value("masked vsaddu vxsat", 64'(resp.vxsat), 0);
    expect_value("masked vsaddu csr", 64'(model.vxsat), 0);
    void'(run(vsetivli(5'd1, 5'd1, 10'(vtypei(E8, M1)))));
    resp = run(opv(6'b100000, 1, 5'd2, 5'd3, IVV, 5'd4));
    expect_value("vsaddu tail no vxsat", 64'(resp.vxsat), 1);
    void'(run(vsetivli(5'd1, 5'd0, 10'(vtypei(E8, M1)))));
    void'(run(csr_insn(CSR_VXSAT, 3'b101, 5'd0)));
    resp = run(opv(6'b100000, 1, 5'd2, 5'd3, IVV, 5'd4));
    expect_value("vsaddu vl 0 vxsat", 64'(resp.vxsat), 0);

    // Averaging, scaling shifts and vsmul in each rounding mode
    set_vtype(E8, M1, 4);
    model.write_elem(5, 0, 8, 8'hff);
    model.write_elem(5, 1, 8, 8'h80);
    model.write_elem(5, 2, 8, 5);
    model.write_elem(5, 3, 8, 8'h80);
    model.write_elem(6, 0, 8, 8'hfe);
    model.write_elem(6, 1, 8, 8'hff);
    model.write_elem(6, 2, 8, 10);
    model.write_elem(6, 3, 8, 8'h7f);
    model.write_elem(7, 0, 8, 8'h48);
    model.write_elem(7, 1, 8, 8'h40);
    model.write_elem(7, 2, 8, 8'h80);
    model.write_elem(7, 3, 8, 8'h87);
    for (int mode = 0; mode < 4; mode++) begin
      set_vxrm(mode);
      void'(run(opv(6'b001000, 1, 5'd5, 5'd6, MVV, 5'd8)));
      expect_elem($sformatf("vaaddu vxrm %0d", mode), 8, 0, 8, aaddu[mode]);
      void'(run(opv(6'b001001, 1, 5'd5, 5'd6, MVV, 5'd8)));
      expect_elem($sformatf("vaadd vxrm %0d", mode), 8, 1, 8, aadd[mode]);
      void'(run(opv(6'b001010, 1, 5'd5, 5'd6, MVV, 5'd8)));
      expect_elem($sformatf("vasubu vxrm %0d", mode), 8, 2, 8, asubu[mode]);
      void'(run(opv(6'b001011, 1, 5'd5, 5'd6, MVV, 5'd8)));
      expect_elem($sformatf("vasub vxrm %0d", mode), 8, 3, 8, asub[mode]);
      void'(run(opv(6'b101010, 1, 5'd5, 5'd4, IVI, 5'd8)));
      expect_elem($sformatf("vssrl.vi vxrm %0d", mode), 8, 0, 8, ssrl[mode]);
      void'(run(opv(6'b101011, 1, 5'd7, 5'd10, IVX, 5'd8), 64'd2));
      expect_elem($sformatf("vssra.vx vxrm %0d", mode), 8, 3, 8, mode < 2 ? 8'he2 : 8'he1);
      resp = run(opv(6'b100111, 1, 5'd7, 5'd7, IVV, 5'd8));
      expect_elem($sformatf("vsmul vxrm %0d", mode), 8, 0, 8, smul[mode]);
      expect_elem($sformatf("vsmul 0.5 * 0.5 vxrm %0d", mode), 8, 1, 8, 8'h20);
      expect_elem($sformatf("vsmul -1 * -1 vxrm %0d", mode), 8, 2, 8, 8'h7f);
      expect_value($sformatf("vsmul vxsat vxrm %0d", mode), 64'(resp.vxsat), 1);
    end

    // Narrowing clips, with rounding that overflows the range
    set_vtype(E8, M1, 4);
    model.write_elem(16, 0, 16, 16'h1234);
    model.write_elem(16, 1, 16, 16'h0ff8);
    model.write_elem(16, 2, 16, 16'h0070);
    model.write_elem(16, 3, 16, 16'h0008);
    set_vxrm(0);
    resp = run(opv(6'b101110, 1, 5'd16, 5'd4, IVI, 5'd20));
    expect_elem("vnclipu.wi high", 20, 0, 8, 8'hff);
    expect_elem("vnclipu.wi rounds to overflow", 20, 1, 8, 8'hff);
    expect_elem("vnclipu.wi", 20, 2, 8, 8'h07);
    expect_elem("vnclipu.wi round up", 20, 3, 8, 8'h01);
    expect_value("vnclipu.wi vxsat", 64'(resp.vxsat), 1);
    set_vxrm(2);
    void'(run(csr_insn(CSR_VXSAT, 3'b101, 5'd0)));
    model.write_elem(16, 0, 16, 16'h0ff8);
    resp = run(opv(6'b101110, 1, 5'd16, 5'd4, IVI, 5'd20));
    expect_elem("vnclipu.wi rdn", 20, 0, 8, 8'hff);
    expect_value("vnclipu.wi rdn no vxsat", 64'(resp.vxsat), 0);
    model.write_elem(16, 0, 16, 16'h8000);
    model.write_elem(16, 1, 16, 16'h7f80);
    model.write_elem(16, 2, 16, 16'hff00);
    model.write_elem(16, 3, 16, 16'hff7f);
    model.write_elem(21, 0, 8, 0);
    model.write_elem(21, 1, 8, 8);
    model.write_elem(21, 2, 8, 8);
    model.write_elem(21, 3, 8, 8'h18);
    set_vxrm(0);
    resp = run(opv(6'b101111, 1, 5'd16, 5'd21, IVV, 5'd20));
    expect_elem("vnclip.wv low", 20, 0, 8, 8'h80);
    expect_elem("vnclip.wv rounds to overflow", 20, 1, 8, 8'h7f);
    expect_elem("vnclip.wv", 20, 2, 8, 8'hff);
    expect_elem("vnclip.wv shift masked to 8", 20, 3, 8, 8'hff);
    expect_value("vnclip.wv vxsat", 64'(resp.vxsat), 1);

    // e64 saturation and vsmul
    set_vtype(E64, M1, 2);
    fill(1, 2, 64, 64'h8000_0000_0000_0000, 0);
    resp = run(opv(6'b100111, 1, 5'd1, 5'd1, IVV, 5'd2));
    expect_elem("vsmul e64 -1 * -1", 2, 0, 64, 64'h7fff_ffff_ffff_ffff);
    resp = run(opv(6'b100001, 1, 5'd1, 5'd10, IVX, 5'd2), 64'hffff_ffff_ffff_ffff);
    expect_elem("vsadd.vx e64 low", 2, 0, 64, 64'h8000_0000_0000_0000);
    expect_value("vsadd.vx e64 vxsat", 64'(resp.vxsat), 1);
  endtask

  // ------------------------------------------------------------------
  // FP instructions: operand plumbing, flags, masks and legality. Element
  // arithmetic is checked against softfloat in tb_ref_fp.

  task automatic test_fp();
    ref_resp_t resp;

    set_vtype(E32, M1, 4);
    fill(2, 16, 32, 32'h3f80_0000, 0);
    fill(3, 16, 32, 32'h4000_0000, 0);
    resp = run(opv(6'b000000, 1, 5'd2, 5'd3, FVV, 5'd4));
    expect_retire("vfadd.vv", resp, 4);
    expect_elem("vfadd.vv", 4, 0, 32, 32'h4040_0000);
    expect_elem("vfadd.vv tail", 4, 4, 32, 0);
    resp = run(opv(6'b000000, 1, 5'd2, 5'd1, FVF, 5'd4), 64'h0000_0000_3f80_0000);
    expect_elem("vfadd.vf unboxed", 4, 1, 32, 32'h7fc0_0000);
    expect_value("vfadd.vf unboxed flags", 64'(resp.fflags), 0);
    void'(run(opv(6'b100111, 1, 5'd2, 5'd1, FVF, 5'd4), 64'hffff_ffff_4040_0000));
    expect_elem("vfrsub.vf", 4, 2, 32, 32'h4000_0000);
    fill(5, 16, 32, 32'h3f80_0000, 0);
    void'(run(opv(6'b101100, 1, 5'd3, 5'd1, FVF, 5'd5), 64'hffff_ffff_4040_0000));
    expect_elem("vfmacc.vf", 5, 0, 32, 32'h40e0_0000);
    fill(5, 16, 32, 32'h3f80_0000, 0);
    void'(run(opv(6'b101101, 1, 5'd3, 5'd1, FVF, 5'd5), 64'hffff_ffff_4040_0000));
    expect_elem("vfnmacc.vf", 5, 0, 32, 32'hc0e0_0000);
    fill(5, 16, 32, 32'h3f80_0000, 0);
    void'(run(opv(6'b101000, 1, 5'd3, 5'd1, FVF, 5'd5), 64'hffff_ffff_4040_0000));
    expect_elem("vfmadd.vf", 5, 0, 32, 32'h40a0_0000);

    // Flags from active body elements only
    fill(6, 16, 32, 32'h0000_0000, 0);
    model.vreg[0] = '0;
    model.vreg[0][1] = 1'b1;
    resp = run(opv(6'b100000, 0, 5'd2, 5'd6, FVV, 5'd7));
    expect_elem("masked vfdiv by 0", 7, 1, 32, 32'h7f80_0000);
    expect_value("masked vfdiv DZ", 64'(resp.fflags), 64'h08);
    model.vreg[0][1] = 1'b0;
    model.vreg[0][5] = 1'b1;
    resp = run(opv(6'b100000, 0, 5'd2, 5'd6, FVV, 5'd7));
    expect_value("vfdiv by 0 only inactive and tail", 64'(resp.fflags), 0);
    fill(8, 16, 32, 32'hbf80_0000, 0);
    resp = run(opv(6'b010011, 1, 5'd8, 5'd0, FVV, 5'd9));
    expect_elem("vfsqrt -1", 9, 0, 32, 32'h7fc0_0000);
    expect_value("vfsqrt -1 NV", 64'(resp.fflags), 64'h10);

    // Compares, classify, sign injection
    model.vreg[10] = {VLEN{1'b1}};
    void'(run(opv(6'b011000, 1, 5'd2, 5'd3, FVV, 5'd10)));
    expect_value("vmfeq.vv bits", 64'(model.vreg[10][7:0]), 64'hf0);
    void'(run(opv(6'b011101, 1, 5'd3, 5'd1, FVF, 5'd10), 64'hffff_ffff_3f80_0000));
    expect_value("vmfgt.vf bits", 64'(model.vreg[10][7:0]), 64'hff);
    void'(run(opv(6'b010011, 1, 5'd6, 5'd16, FVV, 5'd11)));
    expect_elem("vfclass +0", 11, 0, 32, 32'h10);
    void'(run(opv(6'b001001, 1, 5'd2, 5'd1, FVF, 5'd11), 64'hffff_ffff_0000_0000));
    expect_elem("vfsgnjn.vf", 11, 0, 32, 32'hbf80_0000);

    // Conversions, frm from the core, rtz from the instruction
    fill(12, 16, 32, 32'h4020_0000, 0);
    resp = run(opv(6'b010010, 1, 5'd12, 5'd1, FVV, 5'd13), 0, 0, 3'd0);
    expect_elem("vfcvt.x.f rne", 13, 0, 32, 2);
    expect_value("vfcvt.x.f NX", 64'(resp.fflags), 64'h01);
    void'(run(opv(6'b010010, 1, 5'd12, 5'd1, FVV, 5'd13), 0, 0, 3'd3));
    expect_elem("vfcvt.x.f rup", 13, 0, 32, 3);
    void'(run(opv(6'b010010, 1, 5'd12, 5'd7, FVV, 5'd13), 0, 0, 3'd3));
    expect_elem("vfcvt.rtz.x.f", 13, 0, 32, 2);
    fill(14, 8, 64, 64'h3ff0_0000_0400_0000, 0);
    resp = run(opv(6'b010010, 1, 5'd14, 5'd21, FVV, 5'd16));
    expect_elem("vfncvt.rod.f.f.w", 16, 0, 32, 32'h3f80_0001);
    expect_value("vfncvt.rod NX", 64'(resp.fflags), 64'h01);
    void'(run(opv(6'b010010, 1, 5'd14, 5'd20, FVV, 5'd16)));
    expect_elem("vfncvt.f.f.w rne", 16, 0, 32, 32'h3f80_0000);

    // Zvfh 8-bit integer forms
    set_vtype(E8, MF2, 4);
    model.write_elem(17, 0, 8, 8'hfd);
    void'(run(opv(6'b010010, 1, 5'd17, 5'd11, FVV, 5'd18)));
    expect_elem("vfwcvt.f.x.v e8", 18, 0, 16, 16'hc200);
    model.write_elem(19, 0, 16, 16'h5cb0);
    resp = run(opv(6'b010010, 1, 5'd19, 5'd17, FVV, 5'd20));
    expect_elem("vfncvt.x.f.w e8 saturates", 20, 0, 8, 8'h7f);
    expect_value("vfncvt.x.f.w e8 NV", 64'(resp.fflags), 64'h10);
    expect_illegal("vfadd at e8", opv(6'b000000, 1, 5'd2, 5'd3, FVV, 5'd4));
    expect_illegal("vfwcvt.f.f at e8", opv(6'b010010, 1, 5'd17, 5'd12, FVV, 5'd18));

    // Widening
    set_vtype(E16, M1, 4);
    fill(2, 32, 16, 16'h3c00, 0);
    void'(run(opv(6'b110000, 1, 5'd2, 5'd2, FVV, 5'd4)));
    expect_elem("vfwadd.vv", 4, 0, 32, 32'h4000_0000);
    fill(6, 16, 32, 32'h3f80_0000, 0);
    void'(run(opv(6'b111100, 1, 5'd2, 5'd2, FVV, 5'd6)));
    expect_elem("vfwmacc.vv", 6, 3, 32, 32'h4000_0000);
    void'(run(opv(6'b110100, 1, 5'd6, 5'd1, FVF, 5'd8), 64'hffff_ffff_ffff_3c00));
    expect_elem("vfwadd.wf", 8, 0, 32, 32'h4040_0000);
    void'(run(opv(6'b010011, 1, 5'd2, 5'd5, FVV, 5'd10)));
    expect_elem("vfrec7 1.0 e16", 10, 0, 16, 16'h3bf8);
    set_vtype(E32, M1, 4);
    fill(2, 16, 32, 32'h3f80_0000, 0);
    void'(run(opv(6'b010011, 1, 5'd2, 5'd5, FVV, 5'd10)));
    expect_elem("vfrec7 1.0 e32", 10, 0, 32, 32'h3f7f_0000);

    // Legality: frm, SEW, overlap
    expect_illegal("vfadd frm 5", opv(6'b000000, 1, 5'd2, 5'd3, FVV, 5'd4), 0, 3'd5);
    expect_illegal("vfsgnj frm 7", opv(6'b001000, 1, 5'd2, 5'd3, FVV, 5'd4), 0, 3'd7);
    expect_illegal("vfwadd vd low part of vs2", opv(6'b110000, 1, 5'd4, 5'd2, FVV, 5'd4));
    set_vtype(E64, M1, 4);
    expect_illegal("vfwadd at e64", opv(6'b110000, 1, 5'd2, 5'd3, FVV, 5'd4));
    expect_illegal("vfncvt.f.f.w at e64", opv(6'b010010, 1, 5'd2, 5'd20, FVV, 5'd4));

    // vl 0: no flags, no writes
    void'(run(vsetivli(5'd1, 5'd0, 10'(vtypei(E32, M1)))));
    model.vreg[7] = {VLEN{1'b1}};
    resp = run(opv(6'b100000, 1, 5'd2, 5'd6, FVV, 5'd7));
    expect_value("vfdiv vl 0 flags", 64'(resp.fflags), 0);
    expect_value("vfdiv vl 0 writes", 64'(model.vreg[7] == {VLEN{1'b1}}), 1);
  endtask


  // ------------------------------------------------------------------
  // The model alone against a Spike replay (+replay, +image). Instructions
  // of units the model does not execute take Spike's effects instead.

  function automatic bit [63:0] model_csr(int number);
    case (number)
      12'h008: return 64'(model.vstart);
      12'h009: return 64'(model.vxsat);
      12'h00a: return 64'(model.vxrm);
      12'h00f: return {61'd0, model.vxrm, model.vxsat};
      12'hc20: return 64'(model.vl);
      12'hc21: return model.vtype;
      default: return 64'(VLENB);
    endcase
  endfunction

  task automatic test_spike();
    string     replay_path;
    string     image_path;
    string     line;
    string     token;
    int        fd;
    int        count = 0;
    bit        skip = 1'b0;
    bit [47:0] address = '0;
    ref_resp_t resp;
    string     where;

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
      bit [31:0]     insn;
      bit [63:0]     first;
      bit [63:0]     second;
      bit [2:0]      frm;
      bit [VLEN-1:0] value;
      int            number;
      int            size;
      int            logged;
      case (line.substr(0, 0))
        "I": begin
          ref_insn_t d;
          void'($sscanf(line, "I %h %h %h %h", insn, first, second, frm));
          d = model.decode(insn);
          where = $sformatf("replay instruction %0d (%08h)", count, insn);
          count++;
          skip = d.kind == KIND_ARITH && !(d.unit inside {UNIT_IALU, UNIT_IMUL, UNIT_FMA,
                                                          UNIT_FDIV});
          if (!skip) begin
            resp = run(insn, first, second, frm);
            if (resp.trap) fail($sformatf("%s: model traps with cause %0d, Spike retired it",
                                          where, resp.cause));
          end else begin
            model.vstart = '0;
          end
        end
        "V": begin
          void'($sscanf(line, "V %d %h", number, value));
          if (skip) model.vreg[number] = value;
          else if (model.vreg[number] != value)
            fail($sformatf("%s: v%0d model %h Spike %h", where, number, model.vreg[number],
                           value));
        end
        "C": begin
          void'($sscanf(line, "C %h %h", number, first));
          if (!skip && model_csr(number) != first)
            fail($sformatf("%s: CSR %03h model %h Spike %h", where, number, model_csr(number),
                           first));
        end
        "X": begin
          void'($sscanf(line, "X %h", first));
          if (!skip && resp.scalar != first)
            fail($sformatf("%s: scalar model %h Spike %h", where, resp.scalar, first));
        end
        "W": begin
          bit [63:0] seen = '0;
          void'($sscanf(line, "W %h %d %h", first, size, second));
          for (int b = 0; b < size; b++) begin
            if (skip) model.mem[first[47:0]+48'(b)] = second[8*b+:8];
            seen[8*b+:8] = model.read_byte(first[47:0] + 48'(b));
          end
          if (seen != second)
            fail($sformatf("%s: memory %h model %h Spike %h", where, first, seen, second));
        end
        "S": begin
          void'($sscanf(line, "S %h %d %h", first, size, second));
          for (int b = 0; b < size; b++) model.mem[first[47:0]+48'(b)] = second[8*b+:8];
        end
        "F": begin
          void'($sscanf(line, "F %h %h %d", first, second, logged));
          if (!skip && ((first[4:0] | resp.fflags) != second[4:0] ||
                        (resp.fflags != 0) != (logged != 0)))
            fail($sformatf("%s: fflags model %b, Spike %b before and %b after (logged %0d)",
                           where, resp.fflags, first[4:0], second[4:0], logged));
        end
        default: ;
      endcase
      if (errors > 20) break;
    end
    $fclose(fd);
    if (count == 0) fail("replay holds no instruction");
    $display("checked %0d instructions against Spike", count);
  endtask

  // ------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    errors = 0;

    begin
      string tests[$] = '{"vset", "csr", "legal", "int", "mask_tail", "load", "store", "imul",
                          "fixed", "fp", "spike"};
      bit known = 0;
      foreach (tests[k]) begin
        if (test_name != "all" && test_name != tests[k]) continue;
        known = 1;
        model = new();
        case (tests[k])
          "vset": test_vset();
          "csr": test_csr();
          "legal": test_legal();
          "int": test_int();
          "mask_tail": test_mask_tail();
          "load": test_load();
          "store": test_store();
          "imul": test_imul();
          "fixed": test_fixed();
          "fp": test_fp();
          default: test_spike();
        endcase
      end
      if (!known) fail($sformatf("unknown test %s", test_name));
    end

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", first_error, errors);
      $fatal(1);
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
