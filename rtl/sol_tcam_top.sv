// Solstice-TCAM structural top: lookup pipe, update path and registers.
module sol_tcam_top
  import sol_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup requests
    input  logic                  s_axis_req_tvalid,
    output logic                  s_axis_req_tready,
    input  logic [     HDR_W-1:0] s_axis_req_tdata,
    input  logic [REQ_USER_W-1:0] s_axis_req_tuser,

    // Results, taken every cycle they are valid
    output logic                  m_axis_res_tvalid,
    output logic [     RES_W-1:0] m_axis_res_tdata,
    output logic [RES_USER_W-1:0] m_axis_res_tuser,

    // Commands
    input  logic             s_axis_cmd_tvalid,
    output logic             s_axis_cmd_tready,
    input  logic [CMD_W-1:0] s_axis_cmd_tdata,
    input  logic             s_axis_cmd_tlast,

    // Completions
    output logic             m_axis_cpl_tvalid,
    input  logic             m_axis_cpl_tready,
    output logic [CPL_W-1:0] m_axis_cpl_tdata,

    // Registers
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [CSR_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    input  logic [          31:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    output logic [           1:0] s_axil_bresp,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    input  logic [CSR_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,
    output logic [          31:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,

    output logic irq
);

  // RESET
  logic rst_sync_n;

  sol_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // INTERCONNECT
  profile_table_t                                 csr_keybld_profiles;
  range_table_t                                   csr_keybld_ranges;
  bank_map_t                                      bankmap_keybld_map;
  bank_map_t                                      bankmap_prio_map_q6;
  bank_map_t                                      bankmap_prio_map_q7;
  bank_map_t                                      bankmap_cmd_map;
  bank_map_t                                      bankmap_csr_map;
  bank_keys_t                                     keybld_bank_keys_q5;
  lookup_meta_t                                   keybld_result_meta_q5;
  logic                                           keybld_bankmap_valid_q4;
  seq_t                                           keybld_csr_next_seq;

  logic           [ NUM_BANKS-1:0][BANK_ROWS-1:0] bank_prio_match_q6;
  bank_write_t                                    writer_bank_write;
  bank_write_t    [ NUM_BANKS-1:0]                wdec_bank_write;
  bank_read_t     [ NUM_BANKS-1:0]                bank_scrub_read_data;

  winner_t                                        prio_adram_route_win_q8;
  winner_t                                        prio_adram_acl_win_q8;

  ad_t                                            adram_result_route_data_q10;
  ad_t                                            adram_result_acl_data_q10;
  logic                                           adram_result_route_err_q10;
  logic                                           adram_result_acl_err_q10;
  logic           [           1:0]                adram_csr_corrected_q10;
  logic           [           1:0]                adram_csr_uncorrectable_q10;
  slot_t                                          adram_csr_err_slot_q10;
  logic           [           1:0]                adram_csr_refresh_drop;
  logic                                           adram_writer_refresh_valid;
  logic                                           writer_adram_refresh_ready;
  slot_t                                          adram_writer_refresh_slot;
  logic                                           adram_writer_refresh_poison;

  logic           [NUM_TABLES-1:0]                result_csr_lookup_q11;
  logic           [NUM_TABLES-1:0]                result_csr_hit_q11;
  stats_upd_t                                     result_stats_upd_q11;

  logic                                           cmd_writer_op_valid;
  logic                                           writer_cmd_op_ready;
  slot_op_t                                       cmd_writer_op;
  logic                                           writer_cmd_resp_valid;
  slot_resp_t                                     writer_cmd_resp;
  seq_t                                           writer_cmd_search_seq;
  logic                                           writer_cmd_squash;
  logic                                           cmd_writer_squash_clear;
  logic           [ NUM_BANKS-1:0][  ROW_IDX_W:0] writer_valid_count;
  logic                                           writer_init_done;
  ad_write_t                                      writer_adram_write;
  hit_op_t                                        writer_csr_hit_op;
  logic                                           csr_writer_hit_bit;
  logic           [           1:0]                csr_writer_inject_ad;
  logic           [           1:0]                csr_writer_inject_shadow;
  logic                                           csr_writer_inject_parity;
  logic           [           2:0]                writer_csr_inject_used;
  logic                                           writer_csr_shadow_err;
  slot_t                                          writer_csr_shadow_err_slot;
  logic                                           writer_csr_shadow_fixed;
  logic                                           writer_scrub_refresh_ready;
  logic                                           writer_scrub_fix_ready;

  logic           [ NUM_BANKS-1:0]                scrub_bank_read_en;
  row_idx_t                                       scrub_bank_read_row;
  logic                                           scrub_writer_refresh_valid;
  slot_t                                          scrub_writer_refresh_slot;
  logic                                           scrub_writer_fix_valid;
  slot_t                                          scrub_writer_fix_slot;
  logic                                           scrub_csr_parity_err;
  slot_t                                          scrub_csr_parity_slot;
  logic                                           scrub_csr_bank_pass;
  logic                                           csr_scrub_bank_en;
  logic                                           csr_scrub_shadow_en;

  logic                                           cmd_bankmap_move_valid;
  logic                                           bankmap_cmd_move_ready;
  bank_idx_t                                      cmd_bankmap_move_bank;
  logic           [           2:0]                cmd_bankmap_move_dest;
  bank_idx_t                                      cmd_bankmap_move_rank;
  logic                                           bankmap_cmd_move_done;
  seq_t                                           bankmap_cmd_move_stamp;
  logic                                           cmd_plo_req_valid;
  logic                                           plo_cmd_req_ready;
  engine_cmd_t                                    cmd_plo_req;
  logic                                           plo_cmd_done;
  engine_result_t                                 plo_cmd_result;
  logic                                           plo_cmd_result_stamped;
  logic                                           plo_cmd_op_valid;
  logic                                           cmd_plo_op_ready;
  slot_op_t                                       plo_cmd_op;
  logic                                           cmd_plo_resp_valid;
  slot_resp_t                                     cmd_plo_resp;
  logic                                           cmd_plo_renumber_valid;
  renumber_t                                      cmd_plo_renumber;
  logic                                           plo_cmd_renumber_busy;
  route_pos_t     [           1:0]                plo_cmd_pool_first;
  route_pos_t     [           1:0]                plo_cmd_pool_end;
  logic           [           1:0]                plo_cmd_table_used;
  logic                                           cmd_cao_req_valid;
  logic                                           cao_cmd_req_ready;
  engine_cmd_t                                    cmd_cao_req;
  logic                                           cao_cmd_done;
  engine_result_t                                 cao_cmd_result;
  logic                                           cao_cmd_result_stamped;
  logic                                           cao_cmd_op_valid;
  logic                                           cmd_cao_op_ready;
  slot_op_t                                       cao_cmd_op;
  logic                                           cmd_cao_resp_valid;
  slot_resp_t                                     cmd_cao_resp;
  logic                                           cmd_cao_renumber_valid;
  renumber_t                                      cmd_cao_renumber;
  logic                                           cao_cmd_renumber_busy;
  route_pos_t     [           1:0]                cao_cmd_pool_first;
  route_pos_t     [           1:0]                cao_cmd_pool_end;
  logic           [           1:0]                cao_cmd_table_used;
  logic                                           cao_cmd_idle;
  logic           [NUM_TABLES-1:0]                cmd_csr_table_managed;
  logic           [NUM_TABLES-1:0]                cmd_csr_table_frozen;
  logic           [NUM_TABLES-1:0]                cmd_csr_update;
  logic                                           cmd_csr_error;
  logic                                           cmd_csr_busy;

  logic                                           cmd_stats_cpl_valid;
  seq_t                                           cmd_stats_cpl_seq;
  logic                                           csr_stats_req_valid;
  stats_req_t                                     csr_stats_req;
  logic                                           stats_csr_resp_valid;
  stats_resp_t                                    stats_csr_resp;
  stats_inject_t                                  csr_stats_inject;
  logic                                           stats_csr_inject_used;
  logic           [NUM_CNT_KINDS-1:0]             stats_csr_uncorrectable;
  cnt_id_t        [NUM_CNT_KINDS-1:0]             stats_csr_err_index;

  // KEY BUILDER
  sol_keybld u_keybld (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .s_axis_req_tvalid      (s_axis_req_tvalid),
      .s_axis_req_tready      (s_axis_req_tready),
      .s_axis_req_tdata       (s_axis_req_tdata),
      .s_axis_req_tuser       (s_axis_req_tuser),
      .csr_keybld_profiles    (csr_keybld_profiles),
      .csr_keybld_ranges      (csr_keybld_ranges),
      .bankmap_keybld_map     (bankmap_keybld_map),
      .keybld_bank_keys_q5    (keybld_bank_keys_q5),
      .keybld_result_meta_q5  (keybld_result_meta_q5),
      .keybld_bankmap_valid_q4(keybld_bankmap_valid_q4),
      .keybld_csr_next_seq    (keybld_csr_next_seq)
  );

  // BANK WRITE DECODE
  sol_bank_wdec u_bank_wdec (
      .writer_bank_write(writer_bank_write),
      .wdec_bank_write  (wdec_bank_write)
  );

  // BANKS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    sol_tcam_bank u_bank (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .keybld_bank_key_q5  (keybld_bank_keys_q5[b]),
        .bank_prio_match_q6  (bank_prio_match_q6[b]),
        .writer_bank_write   (wdec_bank_write[b]),
        .scrub_bank_read_en  (scrub_bank_read_en[b]),
        .scrub_bank_read_row (scrub_bank_read_row),
        .bank_scrub_read_data(bank_scrub_read_data[b])
    );
  end

  // PRIORITY MERGE
  sol_prio u_prio (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .bank_prio_match_q6     (bank_prio_match_q6),
      .bankmap_prio_map_q6    (bankmap_prio_map_q6),
      .bankmap_prio_map_q7    (bankmap_prio_map_q7),
      .prio_adram_route_win_q8(prio_adram_route_win_q8),
      .prio_adram_acl_win_q8  (prio_adram_acl_win_q8)
  );

  // ASSOCIATED DATA
  sol_adram u_adram (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .prio_adram_route_win_q8    (prio_adram_route_win_q8),
      .prio_adram_acl_win_q8      (prio_adram_acl_win_q8),
      .adram_result_route_data_q10(adram_result_route_data_q10),
      .adram_result_acl_data_q10  (adram_result_acl_data_q10),
      .adram_result_route_err_q10 (adram_result_route_err_q10),
      .adram_result_acl_err_q10   (adram_result_acl_err_q10),
      .writer_adram_write         (writer_adram_write),
      .adram_csr_corrected_q10    (adram_csr_corrected_q10),
      .adram_csr_uncorrectable_q10(adram_csr_uncorrectable_q10),
      .adram_csr_err_slot_q10     (adram_csr_err_slot_q10),
      .adram_writer_refresh_valid (adram_writer_refresh_valid),
      .adram_writer_refresh_ready (writer_adram_refresh_ready),
      .adram_writer_refresh_slot  (adram_writer_refresh_slot),
      .adram_writer_refresh_poison(adram_writer_refresh_poison),
      .adram_csr_refresh_drop     (adram_csr_refresh_drop)
  );

  // RESULT
  sol_result u_result (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .keybld_result_meta_q5      (keybld_result_meta_q5),
      .prio_adram_route_win_q8    (prio_adram_route_win_q8),
      .prio_adram_acl_win_q8      (prio_adram_acl_win_q8),
      .adram_result_route_data_q10(adram_result_route_data_q10),
      .adram_result_acl_data_q10  (adram_result_acl_data_q10),
      .adram_result_route_err_q10 (adram_result_route_err_q10),
      .adram_result_acl_err_q10   (adram_result_acl_err_q10),
      .m_axis_res_tvalid          (m_axis_res_tvalid),
      .m_axis_res_tdata           (m_axis_res_tdata),
      .m_axis_res_tuser           (m_axis_res_tuser),
      .result_csr_lookup_q11      (result_csr_lookup_q11),
      .result_csr_hit_q11         (result_csr_hit_q11),
      .result_stats_upd_q11       (result_stats_upd_q11)
  );

  // PER-ENTRY COUNTERS
  // A completion has left at its handshake. The counter unit answers a later
  // read at a boundary no lower than the completion's commit sequence.
  // verilator lint_off UNUSEDSIGNAL
  completion_t cpl_fields;
  // verilator lint_on UNUSEDSIGNAL

  assign cpl_fields = m_axis_cpl_tdata;
  assign cmd_stats_cpl_valid = m_axis_cpl_tvalid && m_axis_cpl_tready;
  assign cmd_stats_cpl_seq = cpl_fields.commit_seq;

  sol_stats u_stats (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .result_stats_upd_q11   (result_stats_upd_q11),
      .cmd_stats_cpl_valid    (cmd_stats_cpl_valid),
      .cmd_stats_cpl_seq      (cmd_stats_cpl_seq),
      .csr_stats_req_valid    (csr_stats_req_valid),
      .csr_stats_req          (csr_stats_req),
      .stats_csr_resp_valid   (stats_csr_resp_valid),
      .stats_csr_resp         (stats_csr_resp),
      .csr_stats_inject       (csr_stats_inject),
      .stats_csr_inject_used  (stats_csr_inject_used),
      .stats_csr_uncorrectable(stats_csr_uncorrectable),
      .stats_csr_err_index    (stats_csr_err_index)
  );

  // COMMANDS
  sol_cmd u_cmd (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .s_axis_cmd_tvalid      (s_axis_cmd_tvalid),
      .s_axis_cmd_tready      (s_axis_cmd_tready),
      .s_axis_cmd_tdata       (s_axis_cmd_tdata),
      .s_axis_cmd_tlast       (s_axis_cmd_tlast),
      .m_axis_cpl_tvalid      (m_axis_cpl_tvalid),
      .m_axis_cpl_tready      (m_axis_cpl_tready),
      .m_axis_cpl_tdata       (m_axis_cpl_tdata),
      .writer_cmd_init_done   (writer_init_done),
      .cmd_writer_op_valid    (cmd_writer_op_valid),
      .writer_cmd_op_ready    (writer_cmd_op_ready),
      .cmd_writer_op          (cmd_writer_op),
      .writer_cmd_resp_valid  (writer_cmd_resp_valid),
      .writer_cmd_resp        (writer_cmd_resp),
      .writer_cmd_search_seq  (writer_cmd_search_seq),
      .writer_cmd_squash      (writer_cmd_squash),
      .cmd_writer_squash_clear(cmd_writer_squash_clear),
      .writer_cmd_valid_count (writer_valid_count),
      .cmd_bankmap_move_valid (cmd_bankmap_move_valid),
      .bankmap_cmd_move_ready (bankmap_cmd_move_ready),
      .cmd_bankmap_move_bank  (cmd_bankmap_move_bank),
      .cmd_bankmap_move_dest  (cmd_bankmap_move_dest),
      .cmd_bankmap_move_rank  (cmd_bankmap_move_rank),
      .bankmap_cmd_move_done  (bankmap_cmd_move_done),
      .bankmap_cmd_move_stamp (bankmap_cmd_move_stamp),
      .bankmap_cmd_map        (bankmap_cmd_map),
      .cmd_plo_req_valid      (cmd_plo_req_valid),
      .plo_cmd_req_ready      (plo_cmd_req_ready),
      .cmd_plo_req            (cmd_plo_req),
      .plo_cmd_done           (plo_cmd_done),
      .plo_cmd_result         (plo_cmd_result),
      .plo_cmd_result_stamped (plo_cmd_result_stamped),
      .plo_cmd_op_valid       (plo_cmd_op_valid),
      .cmd_plo_op_ready       (cmd_plo_op_ready),
      .plo_cmd_op             (plo_cmd_op),
      .cmd_plo_resp_valid     (cmd_plo_resp_valid),
      .cmd_plo_resp           (cmd_plo_resp),
      .cmd_plo_renumber_valid (cmd_plo_renumber_valid),
      .cmd_plo_renumber       (cmd_plo_renumber),
      .plo_cmd_renumber_busy  (plo_cmd_renumber_busy),
      .plo_cmd_pool_first     (plo_cmd_pool_first),
      .plo_cmd_pool_end       (plo_cmd_pool_end),
      .plo_cmd_table_used     (plo_cmd_table_used),
      .cmd_cao_req_valid      (cmd_cao_req_valid),
      .cao_cmd_req_ready      (cao_cmd_req_ready),
      .cmd_cao_req            (cmd_cao_req),
      .cao_cmd_done           (cao_cmd_done),
      .cao_cmd_result         (cao_cmd_result),
      .cao_cmd_result_stamped (cao_cmd_result_stamped),
      .cao_cmd_op_valid       (cao_cmd_op_valid),
      .cmd_cao_op_ready       (cmd_cao_op_ready),
      .cao_cmd_op             (cao_cmd_op),
      .cmd_cao_resp_valid     (cmd_cao_resp_valid),
      .cmd_cao_resp           (cmd_cao_resp),
      .cmd_cao_renumber_valid (cmd_cao_renumber_valid),
      .cmd_cao_renumber       (cmd_cao_renumber),
      .cao_cmd_renumber_busy  (cao_cmd_renumber_busy),
      .cao_cmd_pool_first     (cao_cmd_pool_first),
      .cao_cmd_pool_end       (cao_cmd_pool_end),
      .cao_cmd_table_used     (cao_cmd_table_used),
      .cao_cmd_idle           (cao_cmd_idle),
      .cmd_csr_table_managed  (cmd_csr_table_managed),
      .cmd_csr_table_frozen   (cmd_csr_table_frozen),
      .cmd_csr_update         (cmd_csr_update),
      .cmd_csr_error          (cmd_csr_error),
      .cmd_csr_busy           (cmd_csr_busy)
  );

  // ACL ENGINE
  sol_plo u_plo (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .cmd_plo_req_valid     (cmd_plo_req_valid),
      .plo_cmd_req_ready     (plo_cmd_req_ready),
      .cmd_plo_req           (cmd_plo_req),
      .plo_cmd_done          (plo_cmd_done),
      .plo_cmd_result        (plo_cmd_result),
      .plo_cmd_result_stamped(plo_cmd_result_stamped),
      .plo_cmd_op_valid      (plo_cmd_op_valid),
      .cmd_plo_op_ready      (cmd_plo_op_ready),
      .plo_cmd_op            (plo_cmd_op),
      .cmd_plo_resp_valid    (cmd_plo_resp_valid),
      .cmd_plo_resp          (cmd_plo_resp),
      .bankmap_plo_map       (bankmap_cmd_map),
      .cmd_plo_renumber_valid(cmd_plo_renumber_valid),
      .cmd_plo_renumber      (cmd_plo_renumber),
      .plo_cmd_renumber_busy (plo_cmd_renumber_busy),
      .plo_cmd_pool_first    (plo_cmd_pool_first),
      .plo_cmd_pool_end      (plo_cmd_pool_end),
      .plo_cmd_table_used    (plo_cmd_table_used)
  );

  // ROUTE ENGINE
  sol_cao u_cao (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .cmd_cao_req_valid     (cmd_cao_req_valid),
      .cao_cmd_req_ready     (cao_cmd_req_ready),
      .cmd_cao_req           (cmd_cao_req),
      .cao_cmd_done          (cao_cmd_done),
      .cao_cmd_result        (cao_cmd_result),
      .cao_cmd_result_stamped(cao_cmd_result_stamped),
      .cao_cmd_op_valid      (cao_cmd_op_valid),
      .cmd_cao_op_ready      (cmd_cao_op_ready),
      .cao_cmd_op            (cao_cmd_op),
      .cmd_cao_resp_valid    (cmd_cao_resp_valid),
      .cmd_cao_resp          (cmd_cao_resp),
      .bankmap_cao_map       (bankmap_cmd_map),
      .cmd_cao_renumber_valid(cmd_cao_renumber_valid),
      .cmd_cao_renumber      (cmd_cao_renumber),
      .cao_cmd_renumber_busy (cao_cmd_renumber_busy),
      .cao_cmd_pool_first    (cao_cmd_pool_first),
      .cao_cmd_pool_end      (cao_cmd_pool_end),
      .cao_cmd_table_used    (cao_cmd_table_used),
      .cao_cmd_idle          (cao_cmd_idle)
  );

  // BANK MAP
  sol_bankmap u_bankmap (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .cmd_bankmap_move_valid (cmd_bankmap_move_valid),
      .bankmap_cmd_move_ready (bankmap_cmd_move_ready),
      .cmd_bankmap_move_bank  (cmd_bankmap_move_bank),
      .cmd_bankmap_move_dest  (cmd_bankmap_move_dest),
      .cmd_bankmap_move_rank  (cmd_bankmap_move_rank),
      .bankmap_cmd_move_done  (bankmap_cmd_move_done),
      .bankmap_cmd_move_stamp (bankmap_cmd_move_stamp),
      .keybld_bankmap_valid_q4(keybld_bankmap_valid_q4),
      .bankmap_keybld_map     (bankmap_keybld_map),
      .bankmap_prio_map_q6    (bankmap_prio_map_q6),
      .bankmap_prio_map_q7    (bankmap_prio_map_q7),
      .bankmap_cmd_map        (bankmap_cmd_map),
      .bankmap_csr_map        (bankmap_csr_map)
  );

  // SCRUB
  sol_scrub u_scrub (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .writer_scrub_init_done    (writer_init_done),
      .csr_scrub_bank_en         (csr_scrub_bank_en),
      .csr_scrub_shadow_en       (csr_scrub_shadow_en),
      .scrub_bank_read_en        (scrub_bank_read_en),
      .scrub_bank_read_row       (scrub_bank_read_row),
      .bank_scrub_read_data      (bank_scrub_read_data),
      .scrub_writer_refresh_valid(scrub_writer_refresh_valid),
      .writer_scrub_refresh_ready(writer_scrub_refresh_ready),
      .scrub_writer_refresh_slot (scrub_writer_refresh_slot),
      .scrub_writer_fix_valid    (scrub_writer_fix_valid),
      .writer_scrub_fix_ready    (writer_scrub_fix_ready),
      .scrub_writer_fix_slot     (scrub_writer_fix_slot),
      .scrub_csr_parity_err      (scrub_csr_parity_err),
      .scrub_csr_parity_slot     (scrub_csr_parity_slot),
      .scrub_csr_bank_pass       (scrub_csr_bank_pass)
  );

  // SLOT WRITER
  sol_slot_writer u_writer (
      .clk                          (clk),
      .rst_n                        (rst_sync_n),
      .cmd_writer_op_valid          (cmd_writer_op_valid),
      .writer_cmd_op_ready          (writer_cmd_op_ready),
      .cmd_writer_op                (cmd_writer_op),
      .writer_cmd_resp_valid        (writer_cmd_resp_valid),
      .writer_cmd_resp              (writer_cmd_resp),
      .writer_cmd_squash            (writer_cmd_squash),
      .cmd_writer_squash_clear      (cmd_writer_squash_clear),
      .adram_writer_refresh_valid   (adram_writer_refresh_valid),
      .writer_adram_refresh_ready   (writer_adram_refresh_ready),
      .adram_writer_refresh_slot    (adram_writer_refresh_slot),
      .adram_writer_refresh_poison  (adram_writer_refresh_poison),
      .scrub_writer_refresh_valid   (scrub_writer_refresh_valid),
      .writer_scrub_refresh_ready   (writer_scrub_refresh_ready),
      .scrub_writer_refresh_slot    (scrub_writer_refresh_slot),
      .scrub_writer_fix_valid       (scrub_writer_fix_valid),
      .writer_scrub_fix_ready       (writer_scrub_fix_ready),
      .scrub_writer_fix_slot        (scrub_writer_fix_slot),
      .bankmap_writer_map           (bankmap_cmd_map),
      .keybld_writer_search_valid_q5(keybld_result_meta_q5.valid),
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

  // REGISTERS
  sol_csr u_csr (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .s_axil_awvalid             (s_axil_awvalid),
      .s_axil_awready             (s_axil_awready),
      .s_axil_awaddr              (s_axil_awaddr),
      .s_axil_awprot              (s_axil_awprot),
      .s_axil_wvalid              (s_axil_wvalid),
      .s_axil_wready              (s_axil_wready),
      .s_axil_wdata               (s_axil_wdata),
      .s_axil_wstrb               (s_axil_wstrb),
      .s_axil_bvalid              (s_axil_bvalid),
      .s_axil_bready              (s_axil_bready),
      .s_axil_bresp               (s_axil_bresp),
      .s_axil_arvalid             (s_axil_arvalid),
      .s_axil_arready             (s_axil_arready),
      .s_axil_araddr              (s_axil_araddr),
      .s_axil_arprot              (s_axil_arprot),
      .s_axil_rvalid              (s_axil_rvalid),
      .s_axil_rready              (s_axil_rready),
      .s_axil_rdata               (s_axil_rdata),
      .s_axil_rresp               (s_axil_rresp),
      .csr_keybld_profiles        (csr_keybld_profiles),
      .csr_keybld_ranges          (csr_keybld_ranges),
      .keybld_csr_next_seq        (keybld_csr_next_seq),
      .writer_init_done           (writer_init_done),
      .cmd_csr_busy               (cmd_csr_busy),
      .cmd_csr_table_managed      (cmd_csr_table_managed),
      .cmd_csr_table_frozen       (cmd_csr_table_frozen),
      .bankmap_csr_map            (bankmap_csr_map),
      .writer_valid_count         (writer_valid_count),
      .result_csr_lookup_q11      (result_csr_lookup_q11),
      .result_csr_hit_q11         (result_csr_hit_q11),
      .cmd_csr_update             (cmd_csr_update),
      .cmd_csr_error              (cmd_csr_error),
      .adram_csr_corrected_q10    (adram_csr_corrected_q10),
      .adram_csr_uncorrectable_q10(adram_csr_uncorrectable_q10),
      .adram_csr_err_slot_q10     (adram_csr_err_slot_q10),
      .adram_csr_refresh_drop     (adram_csr_refresh_drop),
      .writer_csr_shadow_err      (writer_csr_shadow_err),
      .writer_csr_shadow_err_slot (writer_csr_shadow_err_slot),
      .writer_csr_shadow_fixed    (writer_csr_shadow_fixed),
      .scrub_csr_parity_err       (scrub_csr_parity_err),
      .scrub_csr_parity_slot      (scrub_csr_parity_slot),
      .scrub_csr_bank_pass        (scrub_csr_bank_pass),
      .csr_scrub_bank_en          (csr_scrub_bank_en),
      .csr_scrub_shadow_en        (csr_scrub_shadow_en),
      .prio_csr_route_win_q8      (prio_adram_route_win_q8),
      .prio_csr_acl_win_q8        (prio_adram_acl_win_q8),
      .writer_csr_hit_op          (writer_csr_hit_op),
      .csr_writer_hit_bit         (csr_writer_hit_bit),
      .csr_writer_inject_ad       (csr_writer_inject_ad),
      .csr_writer_inject_shadow   (csr_writer_inject_shadow),
      .csr_writer_inject_parity   (csr_writer_inject_parity),
      .writer_csr_inject_used     (writer_csr_inject_used),
      .csr_stats_req_valid        (csr_stats_req_valid),
      .csr_stats_req              (csr_stats_req),
      .stats_csr_resp_valid       (stats_csr_resp_valid),
      .stats_csr_resp             (stats_csr_resp),
      .csr_stats_inject           (csr_stats_inject),
      .stats_csr_inject_used      (stats_csr_inject_used),
      .stats_csr_uncorrectable    (stats_csr_uncorrectable),
      .stats_csr_err_index        (stats_csr_err_index),
      .irq                        (irq)
  );

endmodule
