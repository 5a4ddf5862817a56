// Single writer of the banks, shadow store, associated data and hit bits.
module sol_slot_writer
  import sol_pkg::*;
(
    input  logic                                     clk,
    // verilator lint_off SYNCASYNCNET
    // The bound checker samples rst_n in its disable iff clauses.
    input  logic                                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                                     cmd_writer_op_valid,
    output logic                                     writer_cmd_op_ready,
    input  slot_op_t                                 cmd_writer_op,
    output logic                                     writer_cmd_resp_valid,
    output slot_resp_t                               writer_cmd_resp,
    output logic                                     writer_cmd_squash,
    input  logic                                     cmd_writer_squash_clear,
    input  logic                                     adram_writer_refresh_valid,
    output logic                                     writer_adram_refresh_ready,
    input  slot_t                                    adram_writer_refresh_slot,
    input  logic                                     adram_writer_refresh_poison,
    input  logic                                     scrub_writer_refresh_valid,
    output logic                                     writer_scrub_refresh_ready,
    input  slot_t                                    scrub_writer_refresh_slot,
    input  logic                                     scrub_writer_fix_valid,
    output logic                                     writer_scrub_fix_ready,
    input  slot_t                                    scrub_writer_fix_slot,
    input  bank_map_t                                bankmap_writer_map,
    input  logic                                     keybld_writer_search_valid_q5,
    output seq_t                                     writer_cmd_search_seq,
    output bank_write_t                              writer_bank_write,
    output ad_write_t                                writer_adram_write,
    output hit_op_t                                  writer_csr_hit_op,
    input  logic                                     csr_writer_hit_bit,
    output logic        [NUM_BANKS-1:0][ROW_IDX_W:0] writer_valid_count,
    output logic                                     writer_init_done,
    input  logic        [          1:0]              csr_writer_inject_ad,
    input  logic        [          1:0]              csr_writer_inject_shadow,
    input  logic                                     csr_writer_inject_parity,
    output logic        [          2:0]              writer_csr_inject_used,
    output logic                                     writer_csr_shadow_err,
    output slot_t                                    writer_csr_shadow_err_slot,
    output logic                                     writer_csr_shadow_fixed
);

  // ISSUE TO COMMIT
  logic issue_commit_read_en;
  slot_t issue_commit_read_slot;
  logic [1:0] issue_commit_read_width_log2;
  logic issue_commit_op_valid;
  logic issue_commit_op_engine;
  slot_op_t issue_commit_op;
  logic issue_commit_query_wait;
  logic commit_issue_read_blocked;
  logic commit_issue_query_done;
  logic commit_issue_query_skipped;

  sol_slot_writer_issue u_issue (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .cmd_writer_op_valid         (cmd_writer_op_valid),
      .writer_cmd_op_ready         (writer_cmd_op_ready),
      .cmd_writer_op               (cmd_writer_op),
      .adram_writer_refresh_valid  (adram_writer_refresh_valid),
      .writer_adram_refresh_ready  (writer_adram_refresh_ready),
      .adram_writer_refresh_slot   (adram_writer_refresh_slot),
      .adram_writer_refresh_poison (adram_writer_refresh_poison),
      .scrub_writer_refresh_valid  (scrub_writer_refresh_valid),
      .writer_scrub_refresh_ready  (writer_scrub_refresh_ready),
      .scrub_writer_refresh_slot   (scrub_writer_refresh_slot),
      .scrub_writer_fix_valid      (scrub_writer_fix_valid),
      .writer_scrub_fix_ready      (writer_scrub_fix_ready),
      .scrub_writer_fix_slot       (scrub_writer_fix_slot),
      .bankmap_writer_map          (bankmap_writer_map),
      .commit_issue_init_done      (writer_init_done),
      .commit_issue_read_blocked   (commit_issue_read_blocked),
      .commit_issue_query_done     (commit_issue_query_done),
      .commit_issue_query_skipped  (commit_issue_query_skipped),
      .issue_commit_read_en        (issue_commit_read_en),
      .issue_commit_read_slot      (issue_commit_read_slot),
      .issue_commit_read_width_log2(issue_commit_read_width_log2),
      .issue_commit_op_valid       (issue_commit_op_valid),
      .issue_commit_op_engine      (issue_commit_op_engine),
      .issue_commit_op             (issue_commit_op),
      .issue_commit_query_wait     (issue_commit_query_wait)
  );

  sol_slot_writer_commit u_commit (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .issue_commit_read_en         (issue_commit_read_en),
      .issue_commit_read_slot       (issue_commit_read_slot),
      .issue_commit_read_width_log2 (issue_commit_read_width_log2),
      .issue_commit_op_valid        (issue_commit_op_valid),
      .issue_commit_op_engine       (issue_commit_op_engine),
      .issue_commit_op              (issue_commit_op),
      .issue_commit_query_wait      (issue_commit_query_wait),
      .bankmap_writer_map           (bankmap_writer_map),
      .commit_issue_read_blocked    (commit_issue_read_blocked),
      .commit_issue_query_done      (commit_issue_query_done),
      .commit_issue_query_skipped   (commit_issue_query_skipped),
      .writer_cmd_resp_valid        (writer_cmd_resp_valid),
      .writer_cmd_resp              (writer_cmd_resp),
      .writer_cmd_squash            (writer_cmd_squash),
      .cmd_writer_squash_clear      (cmd_writer_squash_clear),
      .keybld_writer_search_valid_q5(keybld_writer_search_valid_q5),
      .writer_cmd_search_seq        (writer_cmd_search_seq),
      .writer_bank_write            (writer_bank_write),
      .writer_adram_write           (writer_adram_write),
      .writer_csr_hit_op            (writer_csr_hit_op),
      .csr_writer_hit_bit           (csr_writer_hit_bit),
      .writer_valid_count           (writer_valid_count),
      .writer_init_done             (writer_init_done),
      .csr_writer_inject_ad         (csr_writer_inject_ad),
      .csr_writer_inject_shadow     (csr_writer_inject_shadow),
      .csr_writer_inject_parity     (csr_writer_inject_parity),
      .writer_csr_inject_used       (writer_csr_inject_used),
      .writer_csr_shadow_err        (writer_csr_shadow_err),
      .writer_csr_shadow_err_slot   (writer_csr_shadow_err_slot),
      .writer_csr_shadow_fixed      (writer_csr_shadow_fixed)
  );

endmodule
