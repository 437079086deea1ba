// Opcode tables of the vector instructions
module mvu_issue_optable
  import mvu_pkg::*;
  import mvu_issue_pkg::*;
(
    input  logic   [  6:0] opcode_i,
    input  logic   [31:12] insn_i,
    output shape_t         shape_o
);

  // Major opcodes and OP-V categories
  localparam logic [6:0] OpcLoadFp = 7'b0000111;
  localparam logic [6:0] OpcStoreFp = 7'b0100111;
  localparam logic [6:0] OpcOpV = 7'b1010111;
  localparam logic [6:0] OpcSystem = 7'b1110011;

  localparam logic [2:0] F3Opivv = 3'd0;
  localparam logic [2:0] F3Opfvv = 3'd1;
  localparam logic [2:0] F3Opmvv = 3'd2;
  localparam logic [2:0] F3Opivi = 3'd3;
  localparam logic [2:0] F3Opivx = 3'd4;
  localparam logic [2:0] F3Opfvf = 3'd5;
  localparam logic [2:0] F3Opmvx = 3'd6;
  localparam logic [2:0] F3Opcfg = 3'd7;

  logic [6:0] opcode;
  logic [4:0] vs1, vs2;
  logic [2:0] funct3;
  logic [5:0] funct6;
  logic vm;
  logic [2:0] nf;
  logic mew;
  mop_e mop;
  logic [11:0] csr_addr;

  assign opcode = opcode_i;
  assign funct3 = insn_i[14:12];
  assign vs1 = insn_i[19:15];
  assign vs2 = insn_i[24:20];
  assign vm = insn_i[25];
  assign funct6 = insn_i[31:26];
  assign nf = insn_i[31:29];
  assign mew = insn_i[28];
  assign mop = mop_e'(insn_i[27:26]);
  assign csr_addr = insn_i[31:20];

  // Shape fields
  logic known;
  entry_kind_e kind;
  unit_e unit;
  logic [OP_W-1:0] op;
  fmt_e fmt;
  scal_e scal;
  logic vs1_vec;
  logic vs2_vec;
  logic reads_vd;
  logic is_fp;
  logic [3:0] sew_set;
  logic mask_dst;
  logic slide_over;
  logic signed [2:0] d_rel, a_rel, b_rel;
  logic is_mem, is_load, is_ff;
  umop_e umop;
  logic [1:0] mem_eew;

  logic is_vv, is_vx, is_vi, is_vf;

  assign is_vv = (funct3 == F3Opivv) || (funct3 == F3Opmvv) || (funct3 == F3Opfvv);
  assign is_vx = (funct3 == F3Opivx) || (funct3 == F3Opmvx);
  assign is_vi = (funct3 == F3Opivi);
  assign is_vf = (funct3 == F3Opfvf);

  // Opcode tables
  always_comb begin
    known = 1'b0;
    kind = KIND_VECTOR;
    unit = UNIT_IALU;
    op = '0;
    fmt = FMT_SSS;
    scal = SCAL_NONE;
    vs1_vec = 1'b0;
    vs2_vec = 1'b1;
    reads_vd = 1'b0;
    is_fp = 1'b0;
    sew_set = SewAll;
    mask_dst = 1'b0;
    slide_over = 1'b0;
    d_rel = '0;
    a_rel = '0;
    b_rel = '0;
    is_mem = 1'b0;
    is_load = 1'b0;
    is_ff = 1'b0;
    umop = UMOP_NORMAL;
    mem_eew = '0;

    unique case (opcode)
      OpcOpV: begin
        unique case (funct3)
          // Integer arithmetic
          F3Opivv, F3Opivx, F3Opivi: begin
            vs1_vec = is_vv;
            scal = is_vx ? SCAL_X : (is_vi ? SCAL_SIMM : SCAL_NONE);
            unique case (funct6)
              6'h00: begin
                known = 1'b1;
                op = OP_W'(IALU_ADD);
              end
              6'h02: begin
                known = !is_vi;
                op = OP_W'(IALU_SUB);
              end
              6'h03: begin
                known = !is_vv;
                op = OP_W'(IALU_RSUB);
              end
              6'h04, 6'h05, 6'h06, 6'h07: begin
                known = !is_vi;
                op = OP_W'(int'(IALU_MINU) + int'(funct6[1:0]));
              end
              6'h09, 6'h0a, 6'h0b: begin
                known = 1'b1;
                op = OP_W'(int'(IALU_AND) + int'(funct6[1:0]) - 1);
              end
              6'h0c: begin
                known = 1'b1;
                unit = UNIT_PERM;
                op = OP_W'(PERM_RGATHER);
                fmt = FMT_GATHER;
                if (is_vi) scal = SCAL_UIMM;
              end
              6'h0e: begin
                known = 1'b1;
                unit  = UNIT_PERM;
                if (is_vv) begin
                  op  = OP_W'(PERM_RGATHEREI16);
                  fmt = FMT_GATHER16;
                end else begin
                  op = OP_W'(PERM_SLIDEUP);
                  fmt = FMT_SLIDE;
                  slide_over = 1'b1;
                  if (is_vi) scal = SCAL_UIMM;
                end
              end
              6'h0f: begin
                known = !is_vv;
                unit = UNIT_PERM;
                op = OP_W'(PERM_SLIDEDOWN);
                fmt = FMT_SLIDE;
                if (is_vi) scal = SCAL_UIMM;
              end
              6'h10: begin
                known = !vm;
                op = OP_W'(IALU_ADC);
              end
              6'h11: begin
                known = 1'b1;
                op = OP_W'(IALU_MADC);
                fmt = FMT_MSS;
                mask_dst = 1'b1;
              end
              6'h12: begin
                known = !vm && !is_vi;
                op = OP_W'(IALU_SBC);
              end
              6'h13: begin
                known = !is_vi;
                op = OP_W'(IALU_MSBC);
                fmt = FMT_MSS;
                mask_dst = 1'b1;
              end
              6'h17: begin
                // vmerge and vmv.v forms
                known = !vm || (vs2 == '0);
                op = vm ? OP_W'(IALU_MV) : OP_W'(IALU_MERGE);
                vs2_vec = !vm;
              end
              6'h18, 6'h19, 6'h1c, 6'h1d: begin
                known = 1'b1;
                op = OP_W'(int'(IALU_MSEQ) + int'(funct6[2:0]));
                fmt = FMT_MSS;
                mask_dst = 1'b1;
              end
              6'h1a, 6'h1b: begin
                known = !is_vi;
                op = OP_W'(int'(IALU_MSEQ) + int'(funct6[2:0]));
                fmt = FMT_MSS;
                mask_dst = 1'b1;
              end
              6'h1e, 6'h1f: begin
                known = !is_vv;
                op = OP_W'(int'(IALU_MSEQ) + int'(funct6[2:0]));
                fmt = FMT_MSS;
                mask_dst = 1'b1;
              end
              6'h20, 6'h21: begin
                known = 1'b1;
                op = OP_W'(int'(IALU_SADDU) + int'(funct6[1:0]));
              end
              6'h22, 6'h23: begin
                known = !is_vi;
                op = OP_W'(int'(IALU_SADDU) + int'(funct6[1:0]));
              end
              6'h25: begin
                known = 1'b1;
                op = OP_W'(IALU_SLL);
                if (is_vi) scal = SCAL_UIMM;
              end
              6'h27: begin
                if (is_vi) begin
                  // vmv<nr>r.v, nr-1 in simm5
                  known = vm && (vs1 == 5'd0 || vs1 == 5'd1 || vs1 == 5'd3 || vs1 == 5'd7);
                  op = OP_W'(IALU_MVNR);
                  fmt = FMT_MVNR;
                  scal = SCAL_NONE;
                end else begin
                  known = 1'b1;
                  unit = UNIT_IMUL;
                  op = OP_W'(IMUL_SMUL);
                end
              end
              6'h28, 6'h29: begin
                known = 1'b1;
                op = funct6[0] ? OP_W'(IALU_SRA) : OP_W'(IALU_SRL);
                if (is_vi) scal = SCAL_UIMM;
              end
              6'h2a, 6'h2b: begin
                known = 1'b1;
                op = funct6[0] ? OP_W'(IALU_SSRA) : OP_W'(IALU_SSRL);
                if (is_vi) scal = SCAL_UIMM;
              end
              6'h2c, 6'h2d, 6'h2e, 6'h2f: begin
                known = 1'b1;
                unique case (funct6[1:0])
                  2'd0: op = OP_W'(IALU_NSRL);
                  2'd1: op = OP_W'(IALU_NSRA);
                  2'd2: op = OP_W'(IALU_NCLIPU);
                  default: op = OP_W'(IALU_NCLIP);
                endcase
                fmt   = FMT_SDS;
                b_rel = 3'sd1;
                if (is_vi) scal = SCAL_UIMM;
              end
              6'h30, 6'h31: begin
                known = is_vv;
                unit = UNIT_PERM;
                op = funct6[0] ? OP_W'(PERM_WREDSUM) : OP_W'(PERM_WREDSUMU);
                fmt = FMT_RED;
                d_rel = 3'sd1;
                a_rel = 3'sd1;
              end
              default: known = 1'b0;
            endcase
          end

          // Multiply, reductions, masks, permutations
          F3Opmvv, F3Opmvx: begin
            vs1_vec = is_vv;
            scal = is_vx ? SCAL_X : SCAL_NONE;
            unique case (funct6)
              6'h00, 6'h01, 6'h02, 6'h03, 6'h04, 6'h05, 6'h06, 6'h07: begin
                known = is_vv;
                unit = UNIT_PERM;
                op = OP_W'(int'(PERM_REDSUM) + int'(funct6[2:0]));
                fmt = FMT_RED;
              end
              6'h08, 6'h09, 6'h0a, 6'h0b: begin
                known = 1'b1;
                op = OP_W'(int'(IALU_AADDU) + int'(funct6[1:0]));
              end
              6'h0e, 6'h0f: begin
                known = is_vx;
                unit = UNIT_PERM;
                op = funct6[0] ? OP_W'(PERM_SLIDE1DOWN) : OP_W'(PERM_SLIDE1UP);
                fmt = FMT_SLIDE;
                slide_over = !funct6[0];
              end
              6'h10: begin
                unit = UNIT_PERM;
                if (is_vv) begin
                  vs1_vec = 1'b0;
                  if (vs1 == 5'd0) begin
                    known = vm;
                    op = OP_W'(PERM_MV_X_S);
                    fmt = FMT_MVXS;
                  end else if (vs1 == 5'd16 || vs1 == 5'd17) begin
                    known = 1'b1;
                    op = vs1[0] ? OP_W'(PERM_FIRST) : OP_W'(PERM_CPOP);
                    fmt = FMT_CPOP;
                  end
                end else begin
                  known = vm && (vs2 == '0);
                  op = OP_W'(PERM_MV_S_X);
                  fmt = FMT_MVSX;
                  vs2_vec = 1'b0;
                end
              end
              6'h12: begin
                // vzext/vsext, vs1 selects the fraction
                known = is_vv && (vs1 >= 5'd2) && (vs1 <= 5'd7);
                vs1_vec = 1'b0;
                op = vs1[0] ? OP_W'(IALU_SEXT) : OP_W'(IALU_ZEXT);
                fmt = FMT_EXT;
                b_rel = (vs1[2:1] == 2'd1) ? -3'sd3 : ((vs1[2:1] == 2'd2) ? -3'sd2 : -3'sd1);
              end
              6'h14: begin
                vs1_vec = 1'b0;
                unit = UNIT_PERM;
                if (is_vv) begin
                  unique case (vs1)
                    5'd1: begin
                      known = 1'b1;
                      op = OP_W'(PERM_MSBF);
                      fmt = FMT_MSET;
                      mask_dst = 1'b1;
                    end
                    5'd2: begin
                      known = 1'b1;
                      op = OP_W'(PERM_MSOF);
                      fmt = FMT_MSET;
                      mask_dst = 1'b1;
                    end
                    5'd3: begin
                      known = 1'b1;
                      op = OP_W'(PERM_MSIF);
                      fmt = FMT_MSET;
                      mask_dst = 1'b1;
                    end
                    5'd16: begin
                      known = 1'b1;
                      op = OP_W'(PERM_IOTA);
                      fmt = FMT_IOTA;
                    end
                    5'd17: begin
                      known = (vs2 == '0);
                      op = OP_W'(PERM_ID);
                      fmt = FMT_ID;
                      vs2_vec = 1'b0;
                    end
                    default: known = 1'b0;
                  endcase
                end
              end
              6'h17: begin
                known = is_vv && vm;
                unit = UNIT_PERM;
                op = OP_W'(PERM_COMPRESS);
                fmt = FMT_COMPRESS;
              end
              6'h18, 6'h19, 6'h1a, 6'h1b, 6'h1c, 6'h1d, 6'h1e, 6'h1f: begin
                known = is_vv && vm;
                unit  = UNIT_PERM;
                unique case (funct6[2:0])
                  3'd0: op = OP_W'(PERM_MANDN);
                  3'd1: op = OP_W'(PERM_MAND);
                  3'd2: op = OP_W'(PERM_MOR);
                  3'd3: op = OP_W'(PERM_MXOR);
                  3'd4: op = OP_W'(PERM_MORN);
                  3'd5: op = OP_W'(PERM_MNAND);
                  3'd6: op = OP_W'(PERM_MNOR);
                  default: op = OP_W'(PERM_MXNOR);
                endcase
                fmt = FMT_MASKOP;
                mask_dst = 1'b1;
              end
              6'h20, 6'h21, 6'h22, 6'h23: begin
                known = 1'b1;
                unit = UNIT_IMUL;
                op = OP_W'(int'(IMUL_DIVU) + int'(funct6[1:0]));
              end
              6'h24, 6'h25, 6'h26, 6'h27: begin
                known = 1'b1;
                unit  = UNIT_IMUL;
                unique case (funct6[1:0])
                  2'd0: op = OP_W'(IMUL_MULHU);
                  2'd1: op = OP_W'(IMUL_MUL);
                  2'd2: op = OP_W'(IMUL_MULHSU);
                  default: op = OP_W'(IMUL_MULH);
                endcase
              end
              6'h29, 6'h2b, 6'h2d, 6'h2f: begin
                known = 1'b1;
                unit  = UNIT_IMUL;
                unique case (funct6[2:1])
                  2'd0: op = OP_W'(IMUL_MADD);
                  2'd1: op = OP_W'(IMUL_NMSUB);
                  2'd2: op = OP_W'(IMUL_MACC);
                  default: op = OP_W'(IMUL_NMSAC);
                endcase
                reads_vd = 1'b1;
              end
              6'h30, 6'h31, 6'h32, 6'h33: begin
                known = 1'b1;
                op = OP_W'(int'(IALU_WADDU) + int'(funct6[1:0]));
                fmt = FMT_DSS;
                d_rel = 3'sd1;
              end
              6'h34, 6'h35, 6'h36, 6'h37: begin
                known = 1'b1;
                op = OP_W'(int'(IALU_WADDU) + int'(funct6[1:0]));
                fmt = FMT_DDS;
                d_rel = 3'sd1;
                b_rel = 3'sd1;
              end
              6'h38, 6'h3a, 6'h3b: begin
                known = 1'b1;
                unit  = UNIT_IMUL;
                unique case (funct6[1:0])
                  2'd0: op = OP_W'(IMUL_WMULU);
                  2'd2: op = OP_W'(IMUL_WMULSU);
                  default: op = OP_W'(IMUL_WMUL);
                endcase
                fmt   = FMT_DSS;
                d_rel = 3'sd1;
              end
              6'h3c, 6'h3d, 6'h3e, 6'h3f: begin
                known = (funct6 != 6'h3e) || is_vx;
                unit  = UNIT_IMUL;
                unique case (funct6[1:0])
                  2'd0: op = OP_W'(IMUL_WMACCU);
                  2'd1: op = OP_W'(IMUL_WMACC);
                  2'd2: op = OP_W'(IMUL_WMACCUS);
                  default: op = OP_W'(IMUL_WMACCSU);
                endcase
                fmt = FMT_DSS;
                d_rel = 3'sd1;
                reads_vd = 1'b1;
              end
              default: known = 1'b0;
            endcase
          end

          // Floating point
          F3Opfvv, F3Opfvf: begin
            is_fp = 1'b1;
            sew_set = SewFp;
            vs1_vec = is_vv;
            scal = is_vf ? SCAL_F : SCAL_NONE;
            unit = UNIT_FMA;
            unique case (funct6)
              6'h00: begin
                known = 1'b1;
                op = OP_W'(FMA_ADD);
              end
              6'h02: begin
                known = 1'b1;
                op = OP_W'(FMA_SUB);
              end
              6'h01, 6'h03, 6'h05, 6'h07: begin
                known = is_vv;
                unit  = UNIT_PERM;
                unique case (funct6[2:1])
                  2'd0: op = OP_W'(PERM_FREDUSUM);
                  2'd1: op = OP_W'(PERM_FREDOSUM);
                  2'd2: op = OP_W'(PERM_FREDMIN);
                  default: op = OP_W'(PERM_FREDMAX);
                endcase
                fmt = FMT_RED;
              end
              6'h04, 6'h06: begin
                known = 1'b1;
                unit = UNIT_FDIV;
                op = funct6[1] ? OP_W'(FDIV_MAX) : OP_W'(FDIV_MIN);
              end
              6'h08, 6'h09, 6'h0a: begin
                known = 1'b1;
                unit = UNIT_FDIV;
                op = OP_W'(int'(FDIV_SGNJ) + int'(funct6[1:0]));
              end
              6'h0e, 6'h0f: begin
                known = is_vf;
                unit = UNIT_PERM;
                op = funct6[0] ? OP_W'(PERM_FSLIDE1DOWN) : OP_W'(PERM_FSLIDE1UP);
                fmt = FMT_SLIDE;
                slide_over = !funct6[0];
              end
              6'h10: begin
                unit = UNIT_PERM;
                if (is_vv) begin
                  known = vm && (vs1 == '0);
                  vs1_vec = 1'b0;
                  op = OP_W'(PERM_FMV_F_S);
                  fmt = FMT_MVXS;
                end else begin
                  known = vm && (vs2 == '0);
                  op = OP_W'(PERM_FMV_S_F);
                  fmt = FMT_MVSX;
                  vs2_vec = 1'b0;
                end
              end
              6'h12: begin
                // Conversions, selected by vs1
                known = is_vv;
                vs1_vec = 1'b0;
                unit = UNIT_FDIV;
                unique case (vs1)
                  5'd0, 5'd1, 5'd2, 5'd3, 5'd6, 5'd7: begin
                    unique case (vs1[2:0])
                      3'd0: op = OP_W'(FDIV_CVT_XU_F);
                      3'd1: op = OP_W'(FDIV_CVT_X_F);
                      3'd2: op = OP_W'(FDIV_CVT_F_XU);
                      3'd3: op = OP_W'(FDIV_CVT_F_X);
                      3'd6: op = OP_W'(FDIV_CVT_RTZ_XU_F);
                      default: op = OP_W'(FDIV_CVT_RTZ_X_F);
                    endcase
                  end
                  5'd8, 5'd9, 5'd14, 5'd15: begin
                    unique case (vs1[2:0])
                      3'd0: op = OP_W'(FDIV_WCVT_XU_F);
                      3'd1: op = OP_W'(FDIV_WCVT_X_F);
                      3'd6: op = OP_W'(FDIV_WCVT_RTZ_XU_F);
                      default: op = OP_W'(FDIV_WCVT_RTZ_X_F);
                    endcase
                    fmt = FMT_DSS;
                    d_rel = 3'sd1;
                    sew_set = SewFpWide;
                  end
                  5'd10, 5'd11: begin
                    op = vs1[0] ? OP_W'(FDIV_WCVT_F_X) : OP_W'(FDIV_WCVT_F_XU);
                    fmt = FMT_DSS;
                    d_rel = 3'sd1;
                    sew_set = SewToFp16;
                  end
                  5'd12: begin
                    op = OP_W'(FDIV_WCVT_F_F);
                    fmt = FMT_DSS;
                    d_rel = 3'sd1;
                    sew_set = SewFpWide;
                  end
                  5'd16, 5'd17, 5'd22, 5'd23: begin
                    unique case (vs1[2:0])
                      3'd0: op = OP_W'(FDIV_NCVT_XU_F);
                      3'd1: op = OP_W'(FDIV_NCVT_X_F);
                      3'd6: op = OP_W'(FDIV_NCVT_RTZ_XU_F);
                      default: op = OP_W'(FDIV_NCVT_RTZ_X_F);
                    endcase
                    fmt = FMT_SDS;
                    b_rel = 3'sd1;
                    sew_set = SewToFp16;
                  end
                  5'd18, 5'd19: begin
                    op = vs1[0] ? OP_W'(FDIV_NCVT_F_X) : OP_W'(FDIV_NCVT_F_XU);
                    fmt = FMT_SDS;
                    b_rel = 3'sd1;
                    sew_set = SewFpWide;
                  end
                  5'd20, 5'd21: begin
                    op = vs1[0] ? OP_W'(FDIV_NCVT_ROD_F_F) : OP_W'(FDIV_NCVT_F_F);
                    fmt = FMT_SDS;
                    b_rel = 3'sd1;
                    sew_set = SewFpWide;
                  end
                  default: known = 1'b0;
                endcase
              end
              6'h13: begin
                known = is_vv && (vs1 == 5'd0 || vs1 == 5'd4 || vs1 == 5'd5 || vs1 == 5'd16);
                vs1_vec = 1'b0;
                unit = UNIT_FDIV;
                unique case (vs1)
                  5'd4: op = OP_W'(FDIV_RSQRT7);
                  5'd5: op = OP_W'(FDIV_REC7);
                  5'd16: op = OP_W'(FDIV_CLASS);
                  default: op = OP_W'(FDIV_SQRT);
                endcase
              end
              6'h17: begin
                // vfmerge and vfmv.v.f move a checked scalar, so the integer
                // ALU does them.
                known = is_vf && (!vm || (vs2 == '0));
                unit = UNIT_IALU;
                op = vm ? OP_W'(IALU_MV) : OP_W'(IALU_MERGE);
                vs2_vec = !vm;
              end
              6'h18, 6'h19, 6'h1b, 6'h1c: begin
                known = 1'b1;
                unit  = UNIT_FDIV;
                unique case (funct6[2:0])
                  3'd0: op = OP_W'(FDIV_MFEQ);
                  3'd1: op = OP_W'(FDIV_MFLE);
                  3'd3: op = OP_W'(FDIV_MFLT);
                  default: op = OP_W'(FDIV_MFNE);
                endcase
                fmt = FMT_MSS;
                mask_dst = 1'b1;
              end
              6'h1d, 6'h1f: begin
                known = is_vf;
                unit = UNIT_FDIV;
                op = funct6[1] ? OP_W'(FDIV_MFGE) : OP_W'(FDIV_MFGT);
                fmt = FMT_MSS;
                mask_dst = 1'b1;
              end
              6'h20: begin
                known = 1'b1;
                unit = UNIT_FDIV;
                op = OP_W'(FDIV_DIV);
              end
              6'h21: begin
                known = is_vf;
                unit = UNIT_FDIV;
                op = OP_W'(FDIV_RDIV);
              end
              6'h24: begin
                known = 1'b1;
                op = OP_W'(FMA_MUL);
              end
              6'h27: begin
                known = is_vf;
                op = OP_W'(FMA_RSUB);
              end
              6'h28, 6'h29, 6'h2a, 6'h2b, 6'h2c, 6'h2d, 6'h2e, 6'h2f: begin
                known = 1'b1;
                unique case (funct6[2:0])
                  3'd0: op = OP_W'(FMA_MADD);
                  3'd1: op = OP_W'(FMA_NMADD);
                  3'd2: op = OP_W'(FMA_MSUB);
                  3'd3: op = OP_W'(FMA_NMSUB);
                  3'd4: op = OP_W'(FMA_MACC);
                  3'd5: op = OP_W'(FMA_NMACC);
                  3'd6: op = OP_W'(FMA_MSAC);
                  default: op = OP_W'(FMA_NMSAC);
                endcase
                reads_vd = 1'b1;
              end
              6'h30, 6'h32: begin
                known = 1'b1;
                op = funct6[1] ? OP_W'(FMA_WSUB) : OP_W'(FMA_WADD);
                fmt = FMT_DSS;
                d_rel = 3'sd1;
                sew_set = SewFpWide;
              end
              6'h31, 6'h33: begin
                known = is_vv;
                unit = UNIT_PERM;
                op = funct6[1] ? OP_W'(PERM_FWREDOSUM) : OP_W'(PERM_FWREDUSUM);
                fmt = FMT_RED;
                d_rel = 3'sd1;
                a_rel = 3'sd1;
                sew_set = SewFpWide;
              end
              6'h34, 6'h36: begin
                known = 1'b1;
                op = funct6[1] ? OP_W'(FMA_WSUBW) : OP_W'(FMA_WADDW);
                fmt = FMT_DDS;
                d_rel = 3'sd1;
                b_rel = 3'sd1;
                sew_set = SewFpWide;
              end
              6'h38: begin
                known = 1'b1;
                op = OP_W'(FMA_WMUL);
                fmt = FMT_DSS;
                d_rel = 3'sd1;
                sew_set = SewFpWide;
              end
              6'h3c, 6'h3d, 6'h3e, 6'h3f: begin
                known = 1'b1;
                unique case (funct6[1:0])
                  2'd0: op = OP_W'(FMA_WMACC);
                  2'd1: op = OP_W'(FMA_WNMACC);
                  2'd2: op = OP_W'(FMA_WMSAC);
                  default: op = OP_W'(FMA_WNMSAC);
                endcase
                fmt = FMT_DSS;
                d_rel = 3'sd1;
                reads_vd = 1'b1;
                sew_set = SewFpWide;
              end
              default: known = 1'b0;
            endcase
          end

          F3Opcfg: begin
            kind  = KIND_LOCAL;
            known = !insn_i[31] || (insn_i[31:30] == 2'b11) || (insn_i[31:25] == 7'b1000000);
          end

          default: known = 1'b0;
        endcase
      end

      // Loads and stores, widths 1 to 4 are scalar FP
      OpcLoadFp, OpcStoreFp: begin
        is_mem = 1'b1;
        is_load = (opcode == OpcLoadFp);
        unit = UNIT_LSU;
        op = is_load ? OP_W'(LSU_LOAD) : OP_W'(LSU_STORE);
        vs2_vec = 1'b0;
        scal = SCAL_X;
        unique case (funct3)
          3'd0: mem_eew = 2'd0;
          3'd5: mem_eew = 2'd1;
          3'd6: mem_eew = 2'd2;
          default: mem_eew = 2'd3;
        endcase
        known = !mew && (funct3 == 3'd0 || funct3 >= 3'd5);
        if (mop == MOP_UNIT) begin
          fmt = FMT_LDST;
          unique case (vs2)
            5'd0: umop = UMOP_NORMAL;
            5'd8: begin
              umop = UMOP_WHOLE;
              fmt = FMT_WHOLE;
              known = known && vm && (nf == 3'd0 || nf == 3'd1 || nf == 3'd3 || nf == 3'd7) &&
                  (is_load || funct3 == 3'd0);
            end
            5'd11: begin
              umop  = UMOP_MASK;
              known = known && vm && (nf == 3'd0) && (funct3 == 3'd0);
            end
            5'd16: begin
              umop  = UMOP_FF;
              is_ff = 1'b1;
              known = known && is_load;
            end
            default: known = 1'b0;
          endcase
        end else if (mop == MOP_STRIDED) begin
          fmt = FMT_LDST;
        end else begin
          fmt = FMT_LDST_INDEX;
          vs2_vec = 1'b1;
        end
      end

      OpcSystem: begin
        kind = KIND_LOCAL;
        known = (funct3[1:0] != 2'b00) &&
            (csr_addr == CSR_VSTART || csr_addr == CSR_VXSAT || csr_addr == CSR_VXRM ||
             csr_addr == CSR_VCSR || csr_addr == CSR_VL || csr_addr == CSR_VTYPE ||
             csr_addr == CSR_VLENB);
      end

      default: known = 1'b0;
    endcase
  end

  always_comb begin
    shape_o.known = known;
    shape_o.kind = kind;
    shape_o.unit = unit;
    shape_o.op = op;
    shape_o.fmt = fmt;
    shape_o.scal = scal;
    shape_o.vs1_vec = vs1_vec;
    shape_o.vs2_vec = vs2_vec;
    shape_o.reads_vd = reads_vd;
    shape_o.is_fp = is_fp;
    shape_o.sew_set = sew_set;
    shape_o.mask_dst = mask_dst;
    shape_o.slide_over = slide_over;
    shape_o.d_rel = d_rel;
    shape_o.a_rel = a_rel;
    shape_o.b_rel = b_rel;
    shape_o.is_mem = is_mem;
    shape_o.is_load = is_load;
    shape_o.is_ff = is_ff;
    shape_o.umop = umop;
    shape_o.mem_eew = mem_eew;
  end

endmodule
