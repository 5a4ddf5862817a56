// Writer testbench top with flat vectors in place of the struct ports.
module sol_slot_writer_tb
  import sol_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               cmd_writer_op_valid,
    output logic                               writer_cmd_op_ready,
    input  logic [       $bits(slot_op_t)-1:0] cmd_writer_op,
    output logic                               writer_cmd_resp_valid,
    output logic [     $bits(slot_resp_t)-1:0] writer_cmd_resp,
    output logic                               writer_cmd_squash,
    input  logic                               cmd_writer_squash_clear,
    input  logic                               adram_writer_refresh_valid,
    output logic                               writer_adram_refresh_ready,
    input  logic [          $bits(slot_t)-1:0] adram_writer_refresh_slot,
    input  logic                               adram_writer_refresh_poison,
    input  logic                               scrub_writer_refresh_valid,
    output logic                               writer_scrub_refresh_ready,
    input  logic [          $bits(slot_t)-1:0] scrub_writer_refresh_slot,
    input  logic                               scrub_writer_fix_valid,
    output logic                               writer_scrub_fix_ready,
    input  logic [          $bits(slot_t)-1:0] scrub_writer_fix_slot,
    input  logic [      $bits(bank_map_t)-1:0] bankmap_writer_map,
    input  logic                               keybld_writer_search_valid_q5,
    output logic [                  SEQ_W-1:0] writer_cmd_search_seq,
    output logic [    $bits(bank_write_t)-1:0] writer_bank_write,
    output logic [      $bits(ad_write_t)-1:0] writer_adram_write,
    output logic [        $bits(hit_op_t)-1:0] writer_csr_hit_op,
    input  logic                               csr_writer_hit_bit,
    output logic [NUM_BANKS*(ROW_IDX_W+1)-1:0] writer_valid_count,
    output logic                               writer_init_done,
    input  logic [                        1:0] csr_writer_inject_ad,
    input  logic [                        1:0] csr_writer_inject_shadow,
    input  logic                               csr_writer_inject_parity,
    output logic [                        2:0] writer_csr_inject_used,
    output logic                               writer_csr_shadow_err,
    output logic [          $bits(slot_t)-1:0] writer_csr_shadow_err_slot,
    output logic                               writer_csr_shadow_fixed,
    output logic [                       15:0] cfg_num_banks,
    output logic [                       15:0] cfg_bank_rows,
    output logic [                       15:0] cfg_row_w,
    output logic [                       15:0] cfg_ad_write_delay
);

  slot_resp_t resp;
  bank_write_t bank_write;
  ad_write_t ad_write;
  hit_op_t hit_op;
  slot_t err_slot;
  logic [NUM_BANKS-1:0][ROW_IDX_W:0] valid_count;

  assign cfg_num_banks = 16'(NUM_BANKS);
  assign cfg_bank_rows = 16'(BANK_ROWS);
  assign cfg_row_w = 16'(ROW_W);
  assign cfg_ad_write_delay = 16'(AD_WRITE_DELAY);

  assign writer_cmd_resp = resp;
  assign writer_bank_write = bank_write;
  assign writer_adram_write = ad_write;
  assign writer_csr_hit_op = hit_op;
  assign writer_csr_shadow_err_slot = err_slot;
  assign writer_valid_count = valid_count;

  sol_slot_writer u_writer (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cmd_writer_op_valid          (cmd_writer_op_valid),
      .writer_cmd_op_ready          (writer_cmd_op_ready),
      .cmd_writer_op                (slot_op_t'(cmd_writer_op)),
      .writer_cmd_resp_valid        (writer_cmd_resp_valid),
      .writer_cmd_resp              (resp),
      .writer_cmd_squash            (writer_cmd_squash),
      .cmd_writer_squash_clear      (cmd_writer_squash_clear),
      .adram_writer_refresh_valid   (adram_writer_refresh_valid),
      .writer_adram_refresh_ready   (writer_adram_refresh_ready),
      .adram_writer_refresh_slot    (slot_t'(adram_writer_refresh_slot)),
      .adram_writer_refresh_poison  (adram_writer_refresh_poison),
      .scrub_writer_refresh_valid   (scrub_writer_refresh_valid),
      .writer_scrub_refresh_ready   (writer_scrub_refresh_ready),
      .scrub_writer_refresh_slot    (slot_t'(scrub_writer_refresh_slot)),
      .scrub_writer_fix_valid       (scrub_writer_fix_valid),
      .writer_scrub_fix_ready       (writer_scrub_fix_ready),
      .scrub_writer_fix_slot        (slot_t'(scrub_writer_fix_slot)),
      .bankmap_writer_map           (bank_map_t'(bankmap_writer_map)),
      .keybld_writer_search_valid_q5(keybld_writer_search_valid_q5),
      .writer_cmd_search_seq        (writer_cmd_search_seq),
      .writer_bank_write            (bank_write),
      .writer_adram_write           (ad_write),
      .writer_csr_hit_op            (hit_op),
      .csr_writer_hit_bit           (csr_writer_hit_bit),
      .writer_valid_count           (valid_count),
      .writer_init_done             (writer_init_done),
      .csr_writer_inject_ad         (csr_writer_inject_ad),
      .csr_writer_inject_shadow     (csr_writer_inject_shadow),
      .csr_writer_inject_parity     (csr_writer_inject_parity),
      .writer_csr_inject_used       (writer_csr_inject_used),
      .writer_csr_shadow_err        (writer_csr_shadow_err),
      .writer_csr_shadow_err_slot   (err_slot),
      .writer_csr_shadow_fixed      (writer_csr_shadow_fixed)
  );

endmodule
