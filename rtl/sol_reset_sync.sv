// Reset synchronizer, asserted asynchronously and released on clk.
module sol_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  if (STAGES < 1) begin : g_bad_stages
    $error("sol_reset_sync needs STAGES >= 1");
  end

  // The last stage drives asynchronous resets and also feeds the chain.
  // verilator lint_off SYNCASYNCNET
  logic [STAGES-1:0] sync_q;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= STAGES'({sync_q, 1'b1});
    end
  end

  assign rst_sync_n = sync_q[STAGES-1];

endmodule
