// Integrated clock gate with a test override.
module sol_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic gclk
);

`ifdef SOL_MACROS

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );

`else

  logic en_latched;

  always_latch begin
    if (!clk) begin
      en_latched = en | test_en;
    end
  end

  // Continuous assign keeps the gated edge in the same delta as clk, so
  // flops on gclk sample data before same-edge nonblocking updates.
  assign gclk = clk & en_latched;

`endif

endmodule
