// ACL engine wired straight to the slot writer, as the command unit joins them during a command.
module sol_plo_writer_tb
  import sol_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 cmd_plo_req_valid,
    output logic                 plo_cmd_req_ready,
    input  engine_cmd_t          cmd_plo_req,
    output logic                 plo_cmd_done,
    output engine_result_t       plo_cmd_result,
    output logic                 plo_cmd_result_stamped,
    input  bank_map_t            bankmap_map,
    input  logic                 cmd_plo_renumber_valid,
    input  renumber_t            cmd_plo_renumber,
    output logic                 plo_cmd_renumber_busy,
    output route_pos_t     [1:0] plo_cmd_pool_first,
    output route_pos_t     [1:0] plo_cmd_pool_end,
    output logic           [1:0] plo_cmd_table_used,
    output logic                 plo_writer_op_valid,
    output logic                 writer_plo_op_ready,
    output slot_op_t             plo_writer_op,
    output logic                 writer_plo_resp_valid,
    input  logic                 adram_writer_refresh_valid,
    output logic                 writer_adram_refresh_ready,
    input  slot_t                adram_writer_refresh_slot,
    input  logic                 scrub_writer_refresh_valid,
    output logic                 writer_scrub_refresh_ready,
    input  slot_t                scrub_writer_refresh_slot,
    input  logic                 scrub_writer_fix_valid,
    output logic                 writer_scrub_fix_ready,
    input  slot_t                scrub_writer_fix_slot,
    input  logic                 keybld_writer_search_valid_q5,
    input  logic                 csr_writer_hit_bit,
    output bank_write_t          writer_bank_write,
    output logic                 writer_init_done,
    output logic                 writer_csr_shadow_err
);

  slot_resp_t writer_plo_resp;

  // verilator lint_off UNUSEDSIGNAL
  // Writer outputs that the latency test does not look at
  seq_t search_seq;
  ad_write_t adram_write;
  hit_op_t hit_op;
  logic [NUM_BANKS-1:0][ROW_IDX_W:0] valid_count;
  logic [2:0] inject_used;
  slot_t shadow_err_slot;
  logic shadow_fixed;
  // verilator lint_on UNUSEDSIGNAL

  sol_plo u_plo (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cmd_plo_req_valid     (cmd_plo_req_valid),
      .plo_cmd_req_ready     (plo_cmd_req_ready),
      .cmd_plo_req           (cmd_plo_req),
      .plo_cmd_done          (plo_cmd_done),
      .plo_cmd_result        (plo_cmd_result),
      .plo_cmd_result_stamped(plo_cmd_result_stamped),
      .plo_cmd_op_valid      (plo_writer_op_valid),
      .cmd_plo_op_ready      (writer_plo_op_ready),
      .plo_cmd_op            (plo_writer_op),
      .cmd_plo_resp_valid    (writer_plo_resp_valid),
      .cmd_plo_resp          (writer_plo_resp),
      .bankmap_plo_map       (bankmap_map),
      .cmd_plo_renumber_valid(cmd_plo_renumber_valid),
      .cmd_plo_renumber      (cmd_plo_renumber),
      .plo_cmd_renumber_busy (plo_cmd_renumber_busy),
      .plo_cmd_pool_first    (plo_cmd_pool_first),
      .plo_cmd_pool_end      (plo_cmd_pool_end),
      .plo_cmd_table_used    (plo_cmd_table_used)
  );

  sol_slot_writer u_writer (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cmd_writer_op_valid          (plo_writer_op_valid),
      .writer_cmd_op_ready          (writer_plo_op_ready),
      .cmd_writer_op                (plo_writer_op),
      .writer_cmd_resp_valid        (writer_plo_resp_valid),
      .writer_cmd_resp              (writer_plo_resp),
      .writer_cmd_squash            (),
      .cmd_writer_squash_clear      (1'b0),
      .adram_writer_refresh_valid   (adram_writer_refresh_valid),
      .writer_adram_refresh_ready   (writer_adram_refresh_ready),
      .adram_writer_refresh_slot    (adram_writer_refresh_slot),
      .adram_writer_refresh_poison  (1'b0),
      .scrub_writer_refresh_valid   (scrub_writer_refresh_valid),
      .writer_scrub_refresh_ready   (writer_scrub_refresh_ready),
      .scrub_writer_refresh_slot    (scrub_writer_refresh_slot),
      .scrub_writer_fix_valid       (scrub_writer_fix_valid),
      .writer_scrub_fix_ready       (writer_scrub_fix_ready),
      .scrub_writer_fix_slot        (scrub_writer_fix_slot),
      .bankmap_writer_map           (bankmap_map),
      .keybld_writer_search_valid_q5(keybld_writer_search_valid_q5),
      .writer_cmd_search_seq        (search_seq),
      .writer_bank_write            (writer_bank_write),
      .writer_adram_write           (adram_write),
      .writer_csr_hit_op            (hit_op),
      .csr_writer_hit_bit           (csr_writer_hit_bit),
      .writer_valid_count           (valid_count),
      .writer_init_done             (writer_init_done),
      .csr_writer_inject_ad         (2'd0),
      .csr_writer_inject_shadow     (2'd0),
      .csr_writer_inject_parity     (1'b0),
      .writer_csr_inject_used       (inject_used),
      .writer_csr_shadow_err        (writer_csr_shadow_err),
      .writer_csr_shadow_err_slot   (shadow_err_slot),
      .writer_csr_shadow_fixed      (shadow_fixed)
  );

endmodule
