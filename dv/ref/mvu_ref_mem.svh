// Strided, indexed and segment accesses

    // Byte offset from rs1 of field 0 of element i. Index values narrower
    // than 64 bits are zero-extended, and the sums wrap at 64 bits.
    function bit [63:0] mem_offset(ref_insn_t d, issue_req_t req, int i, int fields, int bytes);
      case (d.mop)
        MOP_UNIT: return 64'(i) * 64'(fields * bytes);
        MOP_STRIDED: return 64'(i) * req.rs2;
        default: return read_elem(d.vs2, i, d.eew);
      endcase
    endfunction

    // Fields are checked in element order and, within a segment, in field
    // order: misalignment first, then translation. The lowest faulting
    // field stops the access with the segments below it done and, as in
    // Spike, the fields below it of its own segment. Fault-only-first trims
    // vl at any element but 0.
    function ref_resp_t exec_mem(ref_insn_t d, issue_req_t req);
      bit load = d.kind == KIND_LOAD;
      bit indexed = d.mop == MOP_INDEX_U || d.mop == MOP_INDEX_O;
      bit ff = d.mop == MOP_UNIT && d.umop == UMOP_FF;
      int sew = cur_sew();
      int width = indexed ? sew : d.eew;
      int bytes = width / 8;
      int fields = int'(d.nf) + 1;
      real emul = indexed ? cur_lmul() : real'(d.eew) / sew * cur_lmul();
      int field_regs = emul < 1.0 ? 1 : int'(emul);
      int first = int'(vstart);
      int stop = int'(vl);
      int stop_field = 0;
      bit fault = 1'b0;
      cause_e cause;
      bit [63:0] tval;
      bit [63:0] offsets[];
      bit [PADDR_W-1:0] paddrs[][];

      if (first >= stop) begin
        vstart = '0;
        return retire('0);
      end

      // Every index is read before any element is written, as a destination
      // may overlap its index group where the widths agree
      offsets = new[stop];
      paddrs  = new[stop];
      for (int i = first; i < stop; i++) begin
        offsets[i] = mem_offset(d, req, i, fields, bytes);
        paddrs[i]  = new[fields];
      end

      // Pre-pass
      for (int i = first; i < stop && !fault; i++) begin
        if (!active(d, i)) continue;
        for (int f = 0; f < fields; f++) begin
          bit [63:0] vaddr = req.rs1 + offsets[i] + 64'(f * bytes);
          tlb_status_e status;
          if ((vaddr % 64'(bytes)) != 0) begin
            fault = 1'b1;
            cause = load ? CAUSE_LD_MISALIGN : CAUSE_ST_MISALIGN;
          end else if (!translate(vaddr, !load, paddrs[i][f], status)) begin
            fault = 1'b1;
            if (status == TLB_ACCESS_FAULT) cause = load ? CAUSE_LD_ACCESS : CAUSE_ST_ACCESS;
            else cause = load ? CAUSE_LD_PAGE : CAUSE_ST_PAGE;
          end
          if (fault) begin
            tval = vaddr;
            stop = i;
            stop_field = f;
            break;
          end
        end
      end

      // Data, element by element
      for (int i = first; i <= stop && i < int'(vl); i++) begin
        if (!active(d, i)) continue;
        for (int f = 0; f < (i == stop ? stop_field : fields); f++) begin
          int target = d.vd + f * field_regs;
          if (load) begin
            bit [63:0] value = '0;
            for (int k = 0; k < bytes; k++)
              value[8*k+:8] = read_byte(paddrs[i][f] + PADDR_W'(k));
            write_elem(target, i, width, value);
          end else begin
            bit [63:0] value = read_elem(target, i, width);
            for (int k = 0; k < bytes; k++) mem[paddrs[i][f]+PADDR_W'(k)] = value[8*k+:8];
          end
        end
      end

      if (fault) begin
        if (ff && stop != 0) begin
          vl = VL_W'(stop);
        end else begin
          vstart = VSTART_W'(stop);
          return trap(cause, tval);
        end
      end
      vstart = '0;
      return retire('0);
    endfunction
