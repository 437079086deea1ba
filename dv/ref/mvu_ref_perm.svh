// Permutation unit: reductions, slides, gathers, compress, mask operations
// and scalar moves

    // Sources as they were before the instruction. A reduction may write
    // its own source, so every read goes to this copy.
    bit [VLEN-1:0] perm_old[32];

    // Value of one node of the unordered reduction tree
    typedef struct {
      bit        live;
      bit [63:0] value;
    } perm_node_t;

    function bit [63:0] old_elem(int base, int index, int width);
      int bytes = width / 8;
      bit [63:0] value = '0;
      for (int k = 0; k < bytes; k++) begin
        int position = index * bytes + k;
        value[8*k+:8] = perm_old[(base+position/VLENB)%NUM_VREGS][8*(position%VLENB)+:8];
      end
      return value;
    endfunction

    function bit old_mask(int vector_reg, int index);
      return perm_old[vector_reg][index];
    endfunction

    function bit old_active(ref_insn_t d, int index);
      return d.vm || perm_old[0][index];
    endfunction

    function ref_resp_t exec_perm(ref_insn_t d, issue_req_t req);
      perm_op_e op = perm_op_e'(d.op);
      bit [63:0] scalar = '0;
      bit [4:0] flags = '0;
      ref_resp_t resp;

      perm_old = vreg;
      case (op)
        PERM_REDSUM, PERM_REDAND, PERM_REDOR, PERM_REDXOR, PERM_REDMINU, PERM_REDMIN,
        PERM_REDMAXU, PERM_REDMAX, PERM_WREDSUMU, PERM_WREDSUM:
        int_reduce(d, op);
        PERM_FREDOSUM, PERM_FREDUSUM, PERM_FREDMAX, PERM_FREDMIN, PERM_FWREDOSUM,
        PERM_FWREDUSUM:
        flags = fp_reduce(d, op, req.frm);
        PERM_SLIDEUP, PERM_SLIDEDOWN, PERM_SLIDE1UP, PERM_SLIDE1DOWN, PERM_FSLIDE1UP,
        PERM_FSLIDE1DOWN:
        slide(d, op, req);
        PERM_RGATHER, PERM_RGATHEREI16: gather(d, op, req);
        PERM_COMPRESS: compress(d);
        PERM_CPOP, PERM_FIRST: scalar = mask_scalar(d, op);
        PERM_MSBF, PERM_MSIF, PERM_MSOF: mask_set(d, op);
        PERM_IOTA: iota(d);
        PERM_ID: begin
          for (int i = 0; i < int'(vl); i++)
            if (old_active(d, i)) write_elem(d.vd, i, cur_sew(), 64'(i) & width_mask(cur_sew()));
        end
        PERM_MV_X_S: scalar = sext(old_elem(d.vs2, 0, cur_sew()), cur_sew());
        PERM_FMV_F_S: begin
          scalar = old_elem(d.vs2, 0, cur_sew());
          if (cur_sew() < 64) scalar |= ~64'd0 << cur_sew();
        end
        PERM_MV_S_X: if (vl != 0) write_elem(d.vd, 0, cur_sew(), req.rs1);
        PERM_FMV_S_F: if (vl != 0) write_elem(d.vd, 0, cur_sew(), fp_scalar(req.rs1, cur_sew()));
        default: mask_logic(d, op);
      endcase

      vstart = '0;
      resp = retire(scalar);
      resp.fflags = flags;
      return resp;
    endfunction

    // ------------------------------------------------------------------
    // Reductions

    function void int_reduce(ref_insn_t d, perm_op_e op);
      int sew = cur_sew();
      bit wide = op == PERM_WREDSUMU || op == PERM_WREDSUM;
      int width = wide ? 2 * sew : sew;
      ialu_op_e alu_op;
      bit [63:0] total;

      case (op)
        PERM_REDAND: alu_op = IALU_AND;
        PERM_REDOR: alu_op = IALU_OR;
        PERM_REDXOR: alu_op = IALU_XOR;
        PERM_REDMINU: alu_op = IALU_MINU;
        PERM_REDMIN: alu_op = IALU_MIN;
        PERM_REDMAXU: alu_op = IALU_MAXU;
        PERM_REDMAX: alu_op = IALU_MAX;
        default: alu_op = IALU_ADD;
      endcase

      if (vl == 0) return;
      total = old_elem(d.vs1, 0, width);
      for (int i = 0; i < int'(vl); i++) begin
        bit [63:0] element;
        if (!old_active(d, i)) continue;
        element = old_elem(d.vs2, i, sew);
        if (op == PERM_WREDSUM) element = sext(element, sew);
        total = alu(alu_op, total, element & width_mask(width), width);
      end
      write_elem(d.vd, 0, width, total);
    endfunction

    function bit [4:0] fp_reduce(ref_insn_t d, perm_op_e op, bit [2:0] rm);
      int sew = cur_sew();
      bit wide = op == PERM_FWREDOSUM || op == PERM_FWREDUSUM;
      int width = wide ? 2 * sew : sew;
      bit [63:0] start;
      bit [63:0] total;
      bit [63:0] values[$];
      int indices[$];
      bit [4:0] flags = '0;

      if (vl == 0) return '0;
      start = old_elem(d.vs1, 0, width);

      // Active elements, widened exactly first
      for (int i = 0; i < int'(vl); i++) begin
        bit [63:0] element;
        if (!old_active(d, i)) continue;
        element = old_elem(d.vs2, i, sew);
        if (wide) begin
          mvu_ref_fp_pkg::fp_result_t widened = mvu_ref_fp_pkg::fp_widen(element, sew);
          flags |= widened.flags;
          element = widened.value;
        end
        values.push_back(element);
        indices.push_back(i);
      end

      if (op == PERM_FREDUSUM || op == PERM_FWREDUSUM) begin
        total = unordered_sum(values, indices, start, width, rm, flags);
      end else begin
        total = start;
        foreach (values[k]) begin
          mvu_ref_fp_pkg::fp_result_t r;
          case (op)
            PERM_FREDMIN: r = mvu_ref_fp_pkg::fp_min(total, values[k], width);
            PERM_FREDMAX: r = mvu_ref_fp_pkg::fp_max(total, values[k], width);
            default: r = mvu_ref_fp_pkg::fp_add(total, values[k], width, rm);
          endcase
          flags |= r.flags;
          total = r.value;
        end
      end
      write_elem(d.vd, 0, width, total & width_mask(width));
      return flags;
    endfunction

    // Both inputs live: a rounded add. One live input passes unchanged.
    function perm_node_t tree_node(perm_node_t a, perm_node_t b, int width, bit [2:0] rm,
                                   inout bit [4:0] flags);
      mvu_ref_fp_pkg::fp_result_t r;
      perm_node_t sum;
      if (!a.live) return b;
      if (!b.live) return a;
      r = mvu_ref_fp_pkg::fp_add(a.value, b.value, width, rm);
      flags |= r.flags;
      sum.live = 1'b1;
      sum.value = r.value;
      return sum;
    endfunction

    // Accumulator j = i mod n per element, the lanes of each slot, the
    // slots pairwise, then the scalar
    function bit [63:0] unordered_sum(bit [63:0] values[$], int indices[$], bit [63:0] start,
                                      int width, bit [2:0] rm, inout bit [4:0] flags);
      int count = 256 / width;
      int slots = 64 / width;
      perm_node_t accumulators[16];
      perm_node_t lanes[4];
      perm_node_t root;
      perm_node_t scalar_node;

      foreach (accumulators[j]) accumulators[j].live = 1'b0;
      foreach (values[k]) begin
        perm_node_t element;
        element.live = 1'b1;
        element.value = values[k];
        accumulators[indices[k] % count] = tree_node(accumulators[indices[k] % count], element,
                                                     width, rm, flags);
      end

      for (int s = 0; s < slots; s++)
        lanes[s] = tree_node(tree_node(accumulators[s], accumulators[slots+s], width, rm, flags),
                             tree_node(accumulators[2*slots+s], accumulators[3*slots+s], width,
                                       rm, flags),
                             width, rm, flags);

      case (slots)
        1: root = lanes[0];
        2: root = tree_node(lanes[0], lanes[1], width, rm, flags);
        default:
        root = tree_node(tree_node(lanes[0], lanes[1], width, rm, flags),
                         tree_node(lanes[2], lanes[3], width, rm, flags), width, rm, flags);
      endcase

      // No active element: vs1[0] alone, canonicalized
      if (!root.live) begin
        mvu_ref_fp_pkg::fp_num_t n = mvu_ref_fp_pkg::unpack(start, width);
        if (!n.nan) return start;
        if (n.snan) flags |= mvu_ref_fp_pkg::FLAG_NV;
        return mvu_ref_fp_pkg::canonical_nan(width);
      end
      scalar_node.live = 1'b1;
      scalar_node.value = start;
      return tree_node(root, scalar_node, width, rm, flags).value;
    endfunction

    // ------------------------------------------------------------------
    // Slides, gathers and compress

    function void slide(ref_insn_t d, perm_op_e op, issue_req_t req);
      int sew = cur_sew();
      longint unsigned limit = longint'(vlmax_of(vtype));
      longint unsigned offset = d.opnd == OPND_XREG ? req.rs1 : 64'(d.vs1);
      bit [63:0] scalar = op inside {PERM_FSLIDE1UP, PERM_FSLIDE1DOWN} ?
          fp_scalar(req.rs1, sew) : req.rs1 & width_mask(sew);

      for (int i = 0; i < int'(vl); i++) begin
        longint unsigned index = longint'(i);
        bit [63:0] value;
        if (!old_active(d, i)) continue;
        case (op)
          PERM_SLIDEUP: begin
            if (index < offset) continue;
            value = old_elem(d.vs2, int'(index - offset), sew);
          end
          PERM_SLIDEDOWN: begin
            if (offset < limit && index + offset < limit)
              value = old_elem(d.vs2, int'(index + offset), sew);
            else value = '0;
          end
          PERM_SLIDE1UP, PERM_FSLIDE1UP: value = i == 0 ? scalar : old_elem(d.vs2, i - 1, sew);
          default: value = i == int'(vl) - 1 ? scalar : old_elem(d.vs2, i + 1, sew);
        endcase
        write_elem(d.vd, i, sew, value);
      end
    endfunction

    function void gather(ref_insn_t d, perm_op_e op, issue_req_t req);
      int sew = cur_sew();
      longint unsigned limit = longint'(vlmax_of(vtype));
      for (int i = 0; i < int'(vl); i++) begin
        longint unsigned index;
        if (!old_active(d, i)) continue;
        if (op == PERM_RGATHEREI16) index = old_elem(d.vs1, i, 16);
        else if (d.opnd == OPND_VEC) index = old_elem(d.vs1, i, sew);
        else if (d.opnd == OPND_XREG) index = req.rs1;
        else index = 64'(d.vs1);
        write_elem(d.vd, i, sew, index < limit ? old_elem(d.vs2, int'(index), sew) : 64'd0);
      end
    endfunction

    function void compress(ref_insn_t d);
      int sew = cur_sew();
      int packed_count = 0;
      for (int i = 0; i < int'(vl); i++) begin
        if (!old_mask(d.vs1, i)) continue;
        write_elem(d.vd, packed_count, sew, old_elem(d.vs2, i, sew));
        packed_count++;
      end
    endfunction

    // ------------------------------------------------------------------
    // Mask operations

    function void mask_logic(ref_insn_t d, perm_op_e op);
      for (int i = 0; i < int'(vl); i++) begin
        bit a = old_mask(d.vs2, i);
        bit b = old_mask(d.vs1, i);
        bit value;
        case (op)
          PERM_MAND: value = a & b;
          PERM_MNAND: value = !(a & b);
          PERM_MANDN: value = a & !b;
          PERM_MXOR: value = a ^ b;
          PERM_MOR: value = a | b;
          PERM_MNOR: value = !(a | b);
          PERM_MORN: value = a | !b;
          default: value = !(a ^ b);
        endcase
        write_mask_bit(d.vd, i, value);
      end
    endfunction

    function bit [63:0] mask_scalar(ref_insn_t d, perm_op_e op);
      bit [63:0] count = '0;
      for (int i = 0; i < int'(vl); i++) begin
        if (!old_active(d, i) || !old_mask(d.vs2, i)) continue;
        if (op == PERM_FIRST) return 64'(i);
        count++;
      end
      return op == PERM_FIRST ? ~64'd0 : count;
    endfunction

    // Only active elements take part in the search for the first set bit
    function void mask_set(ref_insn_t d, perm_op_e op);
      bit found = 1'b0;
      for (int i = 0; i < int'(vl); i++) begin
        bit source;
        bit value;
        if (!old_active(d, i)) continue;
        source = old_mask(d.vs2, i);
        case (op)
          PERM_MSBF: value = !found && !source;
          PERM_MSIF: value = !found;
          default: value = !found && source;
        endcase
        if (source) found = 1'b1;
        write_mask_bit(d.vd, i, value);
      end
    endfunction

    function void iota(ref_insn_t d);
      int sew = cur_sew();
      bit [63:0] count = '0;
      for (int i = 0; i < int'(vl); i++) begin
        if (!old_active(d, i)) continue;
        write_elem(d.vd, i, sew, count & width_mask(sew));
        if (old_mask(d.vs2, i)) count++;
      end
    endfunction
