// Carry-save reduction of ROWS_IN rows to ROWS_OUT rows by 3:2 counters
module mvu_fma_csa #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned ROWS_IN = 3,
    parameter int unsigned ROWS_OUT = 2,
    parameter int unsigned ROW_W = WIDTH,
    parameter int unsigned ROW_STEP = 0
) (
    input  logic [ ROWS_IN-1:0][ROW_W-1:0] rows_i,
    output logic [ROWS_OUT-1:0][WIDTH-1:0] rows_o
);

  function automatic int unsigned rows_at(input int unsigned level);
    int unsigned rows;
    rows = ROWS_IN;
    for (int unsigned i = 0; i < level; i++) begin
      rows = rows - rows / 3;
    end
    return rows;
  endfunction

  function automatic int unsigned level_count();
    int unsigned rows, levels;
    rows   = ROWS_IN;
    levels = 0;
    while (rows > ROWS_OUT) begin
      rows = rows - rows / 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = level_count();
  localparam int unsigned RowsLeft = rows_at(Levels);

  // Split per element so Verilator does not see the levels as one circular
  // signal
  logic [WIDTH-1:0] level_rows[Levels+1][ROWS_IN]  /* verilator split_var */;

  // Place row r at bit r * ROW_STEP here rather than in the caller, because
  // synthesis keeps this module apart and only removes the zeros it sees inside
  for (genvar r = 0; r < ROWS_IN; r++) begin : g_input
    assign level_rows[0][r] = WIDTH'(rows_i[r]) << (r * ROW_STEP);
  end

  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int unsigned Rows = rows_at(l);
    localparam int unsigned Triples = Rows / 3;

    for (genvar t = 0; t < Triples; t++) begin : g_counter
      logic [WIDTH-1:0] x, y, z;
      assign x = level_rows[l][3*t];
      assign y = level_rows[l][3*t+1];
      assign z = level_rows[l][3*t+2];
      assign level_rows[l+1][2*t] = x ^ y ^ z;
      assign level_rows[l+1][2*t+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar r = 3 * Triples; r < Rows; r++) begin : g_pass
      assign level_rows[l+1][r-Triples] = level_rows[l][r];
    end

    for (genvar r = Rows - Triples; r < ROWS_IN; r++) begin : g_unused
      assign level_rows[l+1][r] = '0;
    end
  end

  for (genvar r = 0; r < ROWS_OUT; r++) begin : g_output
    if (r < RowsLeft) begin : g_row
      assign rows_o[r] = level_rows[Levels][r];
    end else begin : g_zero
      assign rows_o[r] = '0;
    end
  end

endmodule
