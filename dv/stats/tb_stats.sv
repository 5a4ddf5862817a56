// Counter unit at the size of the build, with its sizes on constant ports.
module tb_stats
  import sol_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  stats_upd_t                         result_stats_upd_q11,
    input  logic                               cmd_stats_cpl_valid,
    input  seq_t                               cmd_stats_cpl_seq,
    input  logic                               csr_stats_req_valid,
    input  stats_req_t                         csr_stats_req,
    output logic                               stats_csr_resp_valid,
    output stats_resp_t                        stats_csr_resp,
    input  stats_inject_t                      csr_stats_inject,
    output logic                               stats_csr_inject_used,
    output logic          [NUM_CNT_KINDS-1:0]  stats_csr_uncorrectable,
    output cnt_id_t       [NUM_CNT_KINDS-1:0]  stats_csr_err_index,
    output logic          [             31:0]  tb_num_ids,
    output logic          [             31:0]  tb_pkt_w,
    output logic          [             31:0]  tb_byte_w,
    output seq_t                               tb_seq_start
);

  // The proof size keeps short counts, so that they wrap in a short run
`ifdef SOL_CFG_PROOF
  localparam int PKT_W = 5;
  localparam int BYTE_W = 9;
`else
  localparam int PKT_W = CNT_PKT_W;
  localparam int BYTE_W = CNT_BYTE_W;
`endif

  assign tb_num_ids = 32'(NUM_COUNTERS);
  assign tb_pkt_w = 32'(PKT_W);
  assign tb_byte_w = 32'(BYTE_W);
  assign tb_seq_start = SEQ_START;

  sol_stats #(
      .NUM_IDS(NUM_COUNTERS),
      .PKT_W  (PKT_W),
      .BYTE_W (BYTE_W)
  ) u_stats (
      .*
  );

endmodule
