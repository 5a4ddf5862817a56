// Shared wrappers side by side: RAMs, FIFO, reset synchronizer, clock gate.
module tb_wrappers #(
    parameter int RAM2_A_DEPTH = 256,
    parameter int RAM2_A_WIDTH = 30,
    parameter int RAM2_B_DEPTH = 64,
    parameter int RAM2_B_WIDTH = 100,
    parameter int RAM1_A_DEPTH = 512,
    parameter int RAM1_A_WIDTH = 40,
    parameter int RAM1_B_DEPTH = 64,
    parameter int RAM1_B_WIDTH = 100,
    parameter int FIFO_DEPTH   = 4,
    parameter int FIFO_WIDTH   = 12,
    parameter int SYNC_STAGES  = 2
) (
    input logic clk,
    input logic rst_n,

    // TWO-PORT RAMS
    input  logic                            ram2_a_rd_en,
    input  logic [$clog2(RAM2_A_DEPTH)-1:0] ram2_a_rd_addr,
    output logic [        RAM2_A_WIDTH-1:0] ram2_a_rd_data,
    input  logic                            ram2_a_wr_en,
    input  logic [$clog2(RAM2_A_DEPTH)-1:0] ram2_a_wr_addr,
    input  logic [        RAM2_A_WIDTH-1:0] ram2_a_wr_data,
    input  logic                            ram2_b_rd_en,
    input  logic [$clog2(RAM2_B_DEPTH)-1:0] ram2_b_rd_addr,
    output logic [        RAM2_B_WIDTH-1:0] ram2_b_rd_data,
    input  logic                            ram2_b_wr_en,
    input  logic [$clog2(RAM2_B_DEPTH)-1:0] ram2_b_wr_addr,
    input  logic [        RAM2_B_WIDTH-1:0] ram2_b_wr_data,

    // ONE-PORT RAMS
    input  logic                            ram1_a_en,
    input  logic                            ram1_a_we,
    input  logic [$clog2(RAM1_A_DEPTH)-1:0] ram1_a_addr,
    input  logic [        RAM1_A_WIDTH-1:0] ram1_a_wdata,
    output logic [        RAM1_A_WIDTH-1:0] ram1_a_rdata,
    input  logic                            ram1_b_en,
    input  logic                            ram1_b_we,
    input  logic [$clog2(RAM1_B_DEPTH)-1:0] ram1_b_addr,
    input  logic [        RAM1_B_WIDTH-1:0] ram1_b_wdata,
    output logic [        RAM1_B_WIDTH-1:0] ram1_b_rdata,

    // FIFO
    input  logic                            fifo_in_valid,
    output logic                            fifo_in_ready,
    input  logic [          FIFO_WIDTH-1:0] fifo_in_data,
    output logic                            fifo_out_valid,
    input  logic                            fifo_out_ready,
    output logic [          FIFO_WIDTH-1:0] fifo_out_data,
    output logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count,

    // RESET AND CLOCK
    input  logic sync_rst_n,
    output logic sync_rst_sync_n,
    input  logic gate_en,
    input  logic gate_test_en,
    output logic gate_gclk,
    output logic macros_on
);

`ifdef SOL_MACROS
  assign macros_on = 1'b1;
`else
  assign macros_on = 1'b0;
`endif

  sol_ram_1r1w #(
      .DEPTH(RAM2_A_DEPTH),
      .WIDTH(RAM2_A_WIDTH)
  ) u_ram2_a (
      .clk    (clk),
      .rd_en  (ram2_a_rd_en),
      .rd_addr(ram2_a_rd_addr),
      .rd_data(ram2_a_rd_data),
      .wr_en  (ram2_a_wr_en),
      .wr_addr(ram2_a_wr_addr),
      .wr_data(ram2_a_wr_data)
  );

  sol_ram_1r1w #(
      .DEPTH(RAM2_B_DEPTH),
      .WIDTH(RAM2_B_WIDTH)
  ) u_ram2_b (
      .clk    (clk),
      .rd_en  (ram2_b_rd_en),
      .rd_addr(ram2_b_rd_addr),
      .rd_data(ram2_b_rd_data),
      .wr_en  (ram2_b_wr_en),
      .wr_addr(ram2_b_wr_addr),
      .wr_data(ram2_b_wr_data)
  );

  sol_ram_1p #(
      .DEPTH(RAM1_A_DEPTH),
      .WIDTH(RAM1_A_WIDTH)
  ) u_ram1_a (
      .clk  (clk),
      .en   (ram1_a_en),
      .we   (ram1_a_we),
      .addr (ram1_a_addr),
      .wdata(ram1_a_wdata),
      .rdata(ram1_a_rdata)
  );

  sol_ram_1p #(
      .DEPTH(RAM1_B_DEPTH),
      .WIDTH(RAM1_B_WIDTH)
  ) u_ram1_b (
      .clk  (clk),
      .en   (ram1_b_en),
      .we   (ram1_b_we),
      .addr (ram1_b_addr),
      .wdata(ram1_b_wdata),
      .rdata(ram1_b_rdata)
  );

  sol_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FIFO_WIDTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  sol_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_reset_sync (
      .clk       (clk),
      .rst_n     (sync_rst_n),
      .rst_sync_n(sync_rst_sync_n)
  );

  sol_clock_gate u_clock_gate (
      .clk    (clk),
      .en     (gate_en),
      .test_en(gate_test_en),
      .gclk   (gate_gclk)
  );

endmodule
