// First-request latency of masked accesses, reached from run_latency_test

  // Mask words and index groups reach the memory unit one per cycle, so a
  // first request may trail the one with every element active by vl/32
  // cycles and this margin. An access with no active element gets the same
  // allowance over a masked unit-stride one.
  localparam int LATENCY_MARGIN = 16;

  // Every access runs across a page boundary
  localparam bit [63:0] LATENCY_UNIT_BASE = VA_DATA + 64'h4000 - 64'd256;
  localparam bit [63:0] LATENCY_STRIDED_BASE = VA_DATA + 64'h8000 - 64'd256;
  localparam bit [63:0] LATENCY_INDEXED_BASE = VA_DATA + 64'hC000 - 64'd128;
  localparam bit [63:0] LATENCY_SEGMENT_BASE = VA_DATA + 64'h10000 - 64'd256;

  typedef enum {LF_UNIT, LF_STRIDED, LF_INDEX_ZERO, LF_INDEX_SPREAD, LF_SEGMENT} latency_form_e;

  typedef struct {
    string  access;
    int     vl;
    string  active;
    int     k;
    longint request;
    longint response;
  } latency_row_t;

  latency_row_t latency_rows[$];

  function automatic int latency_allowance(int vl);
    /*verilator no_inline_task*/
    return vl / 32 + LATENCY_MARGIN;
  endfunction

  function automatic string latency_name(bit store, latency_form_e form);
    /*verilator no_inline_task*/
    string op = store ? "vs" : "vl";
    case (form)
      LF_UNIT: return $sformatf("%se8.v", op);
      LF_STRIDED: return $sformatf("%sse8.v stride 1", op);
      LF_INDEX_ZERO: return $sformatf("%suxei8.v indices 0", op);
      LF_INDEX_SPREAD: return $sformatf("%suxei8.v spread", op);
      default: return $sformatf("%sseg2e8.v", op);
    endcase
  endfunction

  // Mask table on the index pages, read back by a vlm.v into v0
  // Mask table on the index pages, a whole register of bits
  function automatic bit [63:0] mask_table(bit [VLEN-1:0] bits);
    /*verilator no_inline_task*/
    bit [63:0] table_va;
    if (index_used + VLENB > INDEX_PAGES * 4096) index_used = 0;
    for (int b = 0; b < VLENB; b++) env.poke(PA_INDEX + 48'(index_used + b), bits[8*b+:8]);
    table_va = VA_INDEX + 64'(index_used);
    index_used += VLENB;
    return table_va;
  endfunction

  function automatic prog_item_t mask_bits_load(bit [VLEN-1:0] bits);
    /*verilator no_inline_task*/
    return vlm(0, mask_table(bits));
  endfunction

  function automatic prog_item_t latency_item(bit store, latency_form_e form, bit masked);
    /*verilator no_inline_task*/
    case (form)
      LF_UNIT:
        return store ? vstore(8, 8, LATENCY_UNIT_BASE, !masked) :
                       vload(8, 8, LATENCY_UNIT_BASE, !masked);
      LF_STRIDED: return strided(store, 8, 1, 8, LATENCY_STRIDED_BASE, 64'd1, !masked);
      LF_INDEX_ZERO, LF_INDEX_SPREAD:
        return indexed(store, 1'b0, 8, 1, 8, LATENCY_INDEXED_BASE, 24, !masked);
      default: return segment(store, 8, 2, 8, LATENCY_SEGMENT_BASE, !masked);
    endcase
  endfunction

  // e8 at m8 for vl 512 and m4 for vl 256, mask in v0, indices in v24.
  // Spread offsets repeat, so an indexed store takes its data from a table
  // of the offsets, and elements that meet on one byte write the same value
  // in whatever order they land.
  function automatic void latency_setup(output prog_item_t setup[$], input bit store,
                                        latency_form_e form, int vl, bit masked,
                                        bit [VLEN-1:0] mask, int vstart);
    /*verilator no_inline_task*/
    setup.delete();
    setup.push_back(vset(vl, 8, vl > 256 ? 3 : 2));
    if (masked) setup.push_back(mask_bits_load(mask));

    if (form == LF_INDEX_ZERO || form == LF_INDEX_SPREAD) begin
      bit [63:0]    offsets[$];
      bit [63:0]    data[$];
      byte unsigned by_offset[256];
      for (int e = 0; e < vl; e++)
        offsets.push_back(form == LF_INDEX_SPREAD ? 64'(env.rng.range(0, 255)) : 64'd0);
      setup.push_back(index_load(24, 8, offsets));
      if (store) begin
        foreach (by_offset[b]) by_offset[b] = 8'(env.rng.next());
        foreach (offsets[e]) data.push_back(64'(by_offset[offsets[e]]));
        setup.push_back(index_load(8, 8, data));
      end
    end

    if (vstart != 0) setup.push_back(csrw(CSR_VSTART, 64'(vstart)));
  endfunction

  // One access alone and without kills, then a register and memory compare
  task automatic latency_case(bit store, latency_form_e form, int vl, string active, int k,
                              bit masked, bit [VLEN-1:0] mask, int vstart,
                              output longint request, output longint response);
    /*verilator no_inline_task*/
    prog_item_t setup[$];
    latency_setup(setup, store, form, vl, masked, mask, vstart);
    run_watched(setup, latency_item(store, form, masked), 1'b0);
    request = watched.request_first;
    response = watched.resp_at;
    latency_rows.push_back('{access: latency_name(store, form), vl: vl, active: active, k: k,
                             request: request, response: response});
    progress_cases++;
  endtask

  // Masked unit-stride access with no active element, the reference for
  // the other no-active cases
  task automatic unit_none(bit store, int vl, output longint response);
    /*verilator no_inline_task*/
    longint request;
    latency_case(store, LF_UNIT, vl, "none", -1, 1'b1, '0, 0, request, response);
    if (response < 0)
      progress_failures.push_back($sformatf("%s vl %0d, no element active: no response",
                                            latency_name(store, LF_UNIT), vl));
  endtask

  // k leading inactive elements, then either every element from k on or
  // element k alone active, and last no element active. Both variants are
  // held to the access with every element active, because inactive elements
  // behind the first active one must not hold back its request either.
  task automatic latency_form(bit store, latency_form_e form, longint unit_response);
    /*verilator no_inline_task*/
    int     vl = form == LF_SEGMENT ? 256 : 512;
    int     allowance = latency_allowance(vl);
    int     leading[$] = '{0, 1, 31, 32, 64, 255};
    string  name = latency_name(store, form);
    longint first_at_zero = -1;
    longint request;
    longint response;
    if (leading[$] != vl - 1) leading.push_back(vl - 1);

    for (int alone = 0; alone < 2; alone++) begin
      string active = alone ? "only k" : "from k";
      foreach (leading[i]) begin
        int            k = leading[i];
        bit [VLEN-1:0] mask = '0;
        for (int e = k; e < (alone ? k + 1 : vl); e++) mask[e] = 1'b1;
        latency_case(store, form, vl, active, k, 1'b1, mask, 0, request, response);
        if (request < 0 || response < 0)
          progress_failures.push_back($sformatf("%s, %s, k %0d: no bus request or no response",
                                                name, active, k));
        else if (!alone && k == 0)
          first_at_zero = request;
        else if (first_at_zero >= 0 && request > first_at_zero + allowance)
          progress_failures.push_back($sformatf("%s, %s, k %0d: first bus request %0d cycles after acceptance, %0d with every element active, allowed %0d more",
                                                name, active, k, request, first_at_zero,
                                                allowance));
      end
    end

    latency_case(store, form, vl, "none", -1, 1'b1, '0, 0, request, response);
    if (response < 0)
      progress_failures.push_back($sformatf("%s, no element active: no response", name));
    else if (unit_response >= 0 && response > unit_response + allowance)
      progress_failures.push_back($sformatf("%s, no element active: response %0d cycles after acceptance, %s %0d, allowed %0d more",
                                            name, response, latency_name(store, LF_UNIT),
                                            unit_response, allowance));
  endtask

  // Unmasked strided access with vstart 0 and large vstarts
  task automatic latency_vstart(bit store);
    /*verilator no_inline_task*/
    int     starts[3] = '{0, 255, 511};
    int     allowance = latency_allowance(512);
    string  name = latency_name(store, LF_STRIDED);
    longint first_at_zero = -1;
    longint request;
    longint response;
    foreach (starts[i]) begin
      latency_case(store, LF_STRIDED, 512, "vstart", starts[i], 1'b0, '0, starts[i],
                   request, response);
      if (request < 0 || response < 0)
        progress_failures.push_back($sformatf("%s, vstart %0d: no bus request or no response",
                                              name, starts[i]));
      else if (starts[i] == 0)
        first_at_zero = request;
      else if (first_at_zero >= 0 && request > first_at_zero + allowance)
        progress_failures.push_back($sformatf("%s, vstart %0d: first bus request %0d cycles after acceptance, %0d at vstart 0, allowed %0d more",
                                              name, starts[i], request, first_at_zero,
                                              allowance));
    end
  endtask

  // Padded by hand because simulators differ on field widths of %s
  function automatic string latency_cell(string text, int width);
    /*verilator no_inline_task*/
    string padded = text;
    while (padded.len() < width) padded = {padded, " "};
    return padded;
  endfunction

  function automatic string latency_figure(longint value);
    /*verilator no_inline_task*/
    return value < 0 ? "-" : $sformatf("%0d", value);
  endfunction

  function automatic void latency_table(string test);
    /*verilator no_inline_task*/
    $display("%s: cycles after acceptance, alone, TLB answer after 1 cycle, 40-cycle memory",
             test);
    $display("  %s%s%s%s%s%s", latency_cell("access", 24), latency_cell("vl", 6),
             latency_cell("active", 9), latency_cell("k", 6), latency_cell("first request", 15),
             "response");
    foreach (latency_rows[r])
      $display("  %s%s%s%s%s%s", latency_cell(latency_rows[r].access, 24),
               latency_cell($sformatf("%0d", latency_rows[r].vl), 6),
               latency_cell(latency_rows[r].active, 9),
               latency_cell(latency_rows[r].k < 0 ? "-" : $sformatf("%0d", latency_rows[r].k), 6),
               latency_cell(latency_figure(latency_rows[r].request), 15),
               latency_figure(latency_rows[r].response));
    $display("%s: a first request may trail the all-active one by vl/32 + %0d cycles, and a no-active response the masked unit-stride one by as much",
             test, LATENCY_MARGIN);
  endfunction

  // Loads or stores, each form after its own unit-stride reference
  task automatic test_mem_first_request(string name, bit store);
    /*verilator no_inline_task*/
    longint unit_512;
    longint unit_256;
    progress_world();
    latency_rows.delete();
    prologue();
    map_index_pages();
    run_program();

    unit_none(store, 512, unit_512);
    unit_none(store, 256, unit_256);
    latency_form(store, LF_STRIDED, unit_512);
    latency_form(store, LF_INDEX_ZERO, unit_512);
    latency_form(store, LF_INDEX_SPREAD, unit_512);
    latency_form(store, LF_SEGMENT, unit_256);
    latency_vstart(store);

    finish();
    latency_table(name);
    progress_verdict(name);
  endtask

  // ------------------------------------------------------------------

  task automatic run_latency_test(string name, output bit found);
    /*verilator no_inline_task*/
    found = 1'b1;
    case (name)
      "mem_first_request_load": test_mem_first_request(name, 1'b0);
      "mem_first_request_store": test_mem_first_request(name, 1'b1);
      default: found = 1'b0;
    endcase
  endtask
