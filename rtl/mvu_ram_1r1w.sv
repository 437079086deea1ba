// One-read one-write RAM with bit write enables
`include "mvu_assert.svh"

module mvu_ram_1r1w #(
  parameter  int unsigned DEPTH = 16,
  parameter  int unsigned WIDTH = 64,
  localparam int unsigned AddrW = $clog2(DEPTH)
) (
  input  logic             clk_i,
  input  logic             rd_en_i,
  input  logic [AddrW-1:0] rd_addr_i,
  output logic [WIDTH-1:0] rd_data_o,
  input  logic             wr_en_i,
  input  logic [AddrW-1:0] wr_addr_i,
  input  logic [WIDTH-1:0] wr_data_i,
  input  logic [WIDTH-1:0] wr_mask_i
);

  // The read data is held until the next read, and a read of the word being
  // written returns the old word.
`ifdef MVU_RAM_MACRO

  // ASAP7 macros side by side across the width, low words only below depth 128
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrW = 7;
  localparam int unsigned NumMacros = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedW = NumMacros * MacroWidth;

  logic [MacroAddrW-1:0] macro_rd_addr;
  logic [MacroAddrW-1:0] macro_wr_addr;
  logic [   PaddedW-1:0] padded_rd_data;
  logic [   PaddedW-1:0] padded_wr_data;
  logic [   PaddedW-1:0] padded_wr_mask;

  assign macro_rd_addr  = MacroAddrW'(rd_addr_i);
  assign macro_wr_addr  = MacroAddrW'(wr_addr_i);
  assign padded_wr_data = PaddedW'(wr_data_i);
  assign padded_wr_mask = PaddedW'(wr_mask_i);
  assign rd_data_o      = padded_rd_data[WIDTH-1:0];

  for (genvar index = 0; index < NumMacros; index++) begin : g_macro
    fakeregfile_128x64 u_macro (
      .rclk     (clk_i),
      .ren_in   (rd_en_i),
      .raddr_in (macro_rd_addr),
      .rdata_out(padded_rd_data[index*MacroWidth+:MacroWidth]),
      .wclk     (clk_i),
      .wen_in   (wr_en_i),
      .waddr_in (macro_wr_addr),
      .wdata_in (padded_wr_data[index*MacroWidth+:MacroWidth]),
      .wmask_in (padded_wr_mask[index*MacroWidth+:MacroWidth])
    );
  end

  `MVU_ASSERT_INIT(FitsMacroDepth, DEPTH <= MacroDepth)

`else

  // Flop body
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= (mem_q[wr_addr_i] & ~wr_mask_i) | (wr_data_i & wr_mask_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_data_o <= mem_q[rd_addr_i];
    end
  end

`endif

  `MVU_ASSERT_INIT(DepthPowerOfTwo, DEPTH == (1 << AddrW))

endmodule
