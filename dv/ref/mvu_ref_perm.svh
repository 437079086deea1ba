// Permutation unit: reductions, slides, gathers, compress, mask operations
// and scalar moves

    function ref_resp_t exec_perm(ref_insn_t d, issue_req_t req);
      $error("mvu_ref: no model yet for permutation instruction %08x", req.insn);
      return illegal(req);
    endfunction
