// Testbench of the RAM wrapper, either body, against its own model
module tb_ram;

  localparam int NumConfigs = 4;
  // Register-file bank, load reorder buffer at full and reduced size, and a
  // width that leaves part of a macro unused. Flat vectors, because Icarus has
  // no array parameters.
  localparam logic [16*NumConfigs-1:0] Depths = {16'd8, 16'd16, 16'd64, 16'd16};
  localparam logic [16*NumConfigs-1:0] Widths = {16'd100, 16'd256, 16'd256, 16'd64};
  localparam int Cycles = 20000;

  logic clk = 1'b0;
  int   cyc = 0;
  int   errors = 0;
  int   checked = 0;

  always #5 clk = ~clk;

  // There is no reset, so the hook is released at the first clock edge and
  // counting starts at the second, the first at which the RAMs sample
  // driven inputs
  tb_coverage_reset u_coverage_reset (
      .clk_i (clk),
      .rst_ni(cyc > 0)
  );

  for (genvar cfg = 0; cfg < NumConfigs; cfg++) begin : g_cfg
    localparam int Depth = int'(Depths[16*cfg+:16]);
    localparam int Width = int'(Widths[16*cfg+:16]);
    localparam int AddrW = $clog2(Depth);

    logic             rd_en;
    logic [AddrW-1:0] rd_addr;
    logic [Width-1:0] rd_data;
    logic             wr_en;
    logic [AddrW-1:0] wr_addr;
    logic [Width-1:0] wr_data;
    logic [Width-1:0] wr_mask;

    logic [Width-1:0] model   [Depth];
    logic [Width-1:0] expected;
    bit               expected_valid = 0;
    int               step = 0;

    mvu_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(Width)
    ) u_ram (
      .clk_i    (clk),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .wr_mask_i(wr_mask)
    );

    function automatic logic [Width-1:0] random_word();
      logic [Width-1:0] word;
      for (int i = 0; i < Width; i += 32) word[i+:32] = $urandom();
      return word;
    endfunction

    // Read data must appear in the cycle after rd_en and hold until the next
    // read. A read of the word being written returns the old word.
    always @(posedge clk) begin
      step++;
      if (expected_valid) begin
        checked++;
        if (rd_data !== expected) begin
          errors++;
          if (errors < 10) begin
            $display("config %0d cycle %0d: read %h expected %h", cfg, cyc, rd_data, expected);
          end
        end
      end
      if (step > 1 && rd_en) begin
        expected = model[rd_addr];
        expected_valid = step > Depth + 1;
      end
      if (step > 1 && wr_en) begin
        model[wr_addr] = (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      end

      // Every word is written in full first, then random traffic
      if (step <= Depth) begin
        rd_en   <= 1'b0;
        wr_en   <= step > 0;
        wr_addr <= AddrW'(step - 1);
        wr_data <= random_word();
        wr_mask <= '1;
      end else begin
        rd_en   <= ($urandom_range(99) < 60);
        rd_addr <= AddrW'($urandom());
        wr_en   <= ($urandom_range(99) < 60);
        wr_addr <= ($urandom_range(99) < 30) ? rd_addr : AddrW'($urandom());
        wr_data <= random_word();
        wr_mask <= ($urandom_range(99) < 20) ? '1 : random_word();
      end
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (Cycles) begin
      @(posedge clk);
      cyc++;
    end
    if (errors != 0 || checked == 0) begin
      $display("TEST FAILED: %0d mismatches in %0d checks", errors, checked);
    end else begin
      $display("ram: %0d reads checked", checked);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
