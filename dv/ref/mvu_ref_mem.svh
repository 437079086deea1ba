// Strided, indexed and segment accesses

    function ref_resp_t exec_mem(ref_insn_t d, issue_req_t req);
      $error("mvu_ref: no model yet for memory instruction %08x", req.insn);
      return illegal(req);
    endfunction
