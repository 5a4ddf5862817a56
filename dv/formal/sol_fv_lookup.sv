// Proof harness of the lookup path from the bank search to the result port.
module sol_fv_lookup
  import sol_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 lookup_valid,
    input logic     [     TAG_W-1:0]            lookup_tag,
    input logic                                 lookup_route_en,
    input logic                                 lookup_route_v6,
    input logic                                 lookup_acl_en,
    input logic                                 lookup_acl_v6,
    input logic     [NEXT_HOP_W-1:0]            lookup_default_next_hop,
    input logic     [  ACTION_W-1:0]            lookup_default_action,
    input logic     [ MAX_GROUP-1:0][ROW_W-1:0] search_key,
    input logic                                 map_assigned,
    input table_e                               map_table,
    input logic                                 write_en,
    input row_idx_t                             write_row,
    input logic     [ MAX_GROUP-1:0]            write_valid,
    input logic     [ MAX_GROUP-1:0][ROW_W-1:0] write_x,
    input logic     [ MAX_GROUP-1:0][ROW_W-1:0] write_y,
    input ad_t                                  write_ad
);
  localparam int LANE_W = $clog2(MAX_GROUP);
  localparam int RESULT_DELAY = LOOKUP_LATENCY - STG_BANK_KEY;
  localparam int SMALL_AD_W = 4;

  // WRITER STAND-IN
  // A bank write lands at the end of its cycle and its associated data
  // AD_WRITE_DELAY cycles later, as the slot writer issues them.
  logic [1:0] width_log2;
  logic [LANE_W-1:0] write_mask;
  row_idx_t write_base;
  bank_write_t writer_bank_write;
  ad_write_t ad_write;
  ad_write_t [AD_WRITE_DELAY-1:0] ad_pipe_q;
  ad_write_t writer_adram_write;

  assign width_log2 = table_width_log2(map_table);
  assign write_mask = LANE_W'((1 << width_log2) - 1);
  assign write_base = write_row & ~row_idx_t'(write_mask);

  always_comb begin
    writer_bank_write = '0;
    writer_bank_write.en = write_en;
    writer_bank_write.slot.row = write_base;
    writer_bank_write.width_log2 = width_log2;
    writer_bank_write.valid = write_valid;
    writer_bank_write.x = write_x;
    writer_bank_write.y = write_y;
  end

  always_comb begin
    ad_write = '0;
    ad_write.en = write_en;
    ad_write.slot.row = write_base;
    ad_write.data = write_ad;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ad_pipe_q <= '0;
    end else begin
      ad_pipe_q <= {ad_pipe_q[AD_WRITE_DELAY-2:0], ad_write};
    end
  end

  assign writer_adram_write = ad_pipe_q[AD_WRITE_DELAY-1];

  // KEY BUILDER STAND-IN
  bank_key_t keybld_bank_key_q5;
  lookup_meta_t keybld_result_meta_q5;
  bank_map_t bankmap_prio_map_q5;
  bank_map_t bankmap_prio_map_q6;
  bank_map_t bankmap_prio_map_q7;
  table_e lookup_route_table;
  table_e lookup_acl_table;
  logic route_searched;
  logic acl_searched;

  assign lookup_route_table = lookup_route_v6 ? TBL_R6 : TBL_R4;
  assign lookup_acl_table = lookup_acl_v6 ? TBL_A6 : TBL_A4;

  assign route_searched = lookup_valid && map_assigned && lookup_route_en
      && map_table == lookup_route_table;
  assign acl_searched = lookup_valid && map_assigned && lookup_acl_en
      && map_table == lookup_acl_table;

  assign keybld_bank_key_q5.en = route_searched || acl_searched;
  assign keybld_bank_key_q5.lane = search_key;

  always_comb begin
    keybld_result_meta_q5 = '0;
    keybld_result_meta_q5.valid = lookup_valid;
    keybld_result_meta_q5.tag = lookup_tag;
    keybld_result_meta_q5.route_en = lookup_route_en;
    keybld_result_meta_q5.route_table = lookup_route_table;
    keybld_result_meta_q5.acl_en = lookup_acl_en;
    keybld_result_meta_q5.acl_table = lookup_acl_table;
    keybld_result_meta_q5.default_next_hop = lookup_default_next_hop;
    keybld_result_meta_q5.default_action = lookup_default_action;
  end

  assign bankmap_prio_map_q5[0] = '{assigned: map_assigned, table_id: map_table, rank: '0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bankmap_prio_map_q6 <= '0;
      bankmap_prio_map_q7 <= '0;
    end else begin
      bankmap_prio_map_q6 <= bankmap_prio_map_q5;
      bankmap_prio_map_q7 <= bankmap_prio_map_q6;
    end
  end

  // DESIGN
  logic [NUM_BANKS-1:0][BANK_ROWS-1:0] bank_prio_match_q6;
  bank_read_t bank_scrub_read_data;
  winner_t prio_adram_route_win_q8;
  winner_t prio_adram_acl_win_q8;
  ad_t adram_result_route_data_q10;
  ad_t adram_result_acl_data_q10;
  logic adram_result_route_err_q10;
  logic adram_result_acl_err_q10;
  logic [1:0] adram_csr_corrected_q10;
  logic [1:0] adram_csr_uncorrectable_q10;
  slot_t adram_csr_err_slot_q10;
  logic adram_writer_refresh_valid;
  slot_t adram_writer_refresh_slot;
  logic adram_writer_refresh_poison;
  logic [1:0] adram_csr_refresh_drop;
  logic m_axis_res_tvalid;
  logic [RES_W-1:0] m_axis_res_tdata;
  logic [NUM_TABLES-1:0] result_csr_lookup_q11;
  logic [NUM_TABLES-1:0] result_csr_hit_q11;

  sol_tcam_bank u_bank (
      .clk                 (clk),
      .rst_n               (rst_n),
      .keybld_bank_key_q5  (keybld_bank_key_q5),
      .bank_prio_match_q6  (bank_prio_match_q6[0]),
      .writer_bank_write   (writer_bank_write),
      .scrub_bank_read_en  (1'b0),
      .scrub_bank_read_row ('0),
      .bank_scrub_read_data(bank_scrub_read_data)
  );

  sol_prio u_prio (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .bank_prio_match_q6     (bank_prio_match_q6),
      .bankmap_prio_map_q6    (bankmap_prio_map_q6),
      .bankmap_prio_map_q7    (bankmap_prio_map_q7),
      .prio_adram_route_win_q8(prio_adram_route_win_q8),
      .prio_adram_acl_win_q8  (prio_adram_acl_win_q8)
  );

  sol_adram u_adram (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .prio_adram_route_win_q8    (prio_adram_route_win_q8),
      .prio_adram_acl_win_q8      (prio_adram_acl_win_q8),
      .writer_adram_write         (writer_adram_write),
      .adram_result_route_data_q10(adram_result_route_data_q10),
      .adram_result_acl_data_q10  (adram_result_acl_data_q10),
      .adram_result_route_err_q10 (adram_result_route_err_q10),
      .adram_result_acl_err_q10   (adram_result_acl_err_q10),
      .adram_csr_corrected_q10    (adram_csr_corrected_q10),
      .adram_csr_uncorrectable_q10(adram_csr_uncorrectable_q10),
      .adram_csr_err_slot_q10     (adram_csr_err_slot_q10),
      .adram_writer_refresh_valid (adram_writer_refresh_valid),
      .adram_writer_refresh_ready (1'b1),
      .adram_writer_refresh_slot  (adram_writer_refresh_slot),
      .adram_writer_refresh_poison(adram_writer_refresh_poison),
      .adram_csr_refresh_drop     (adram_csr_refresh_drop)
  );

  sol_result u_result (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .keybld_result_meta_q5      (keybld_result_meta_q5),
      .prio_adram_route_win_q8    (prio_adram_route_win_q8),
      .prio_adram_acl_win_q8      (prio_adram_acl_win_q8),
      .adram_result_route_data_q10(adram_result_route_data_q10),
      .adram_result_acl_data_q10  (adram_result_acl_data_q10),
      .adram_result_route_err_q10 (adram_result_route_err_q10),
      .adram_result_acl_err_q10   (adram_result_acl_err_q10),
      .m_axis_res_tvalid          (m_axis_res_tvalid),
      .m_axis_res_tdata           (m_axis_res_tdata),
      .result_csr_lookup_q11      (result_csr_lookup_q11),
      .result_csr_hit_q11         (result_csr_hit_q11)
  );

  // SHADOW ENTRIES
  // Rows and data change together at the bank write, which is the
  // boundary every later stage of the pipe must keep.
  logic [BANK_ROWS-1:0] shadow_valid;
  logic [BANK_ROWS-1:0][ROW_W-1:0] shadow_x;
  logic [BANK_ROWS-1:0][ROW_W-1:0] shadow_y;
  ad_t [BANK_ROWS-1:0] shadow_ad;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_shadow
    logic in_group;
    logic [LANE_W-1:0] part;

    assign in_group = write_en && (row_idx_t'(row) & ~row_idx_t'(write_mask)) == write_base;
    assign part = LANE_W'(row) & write_mask;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_valid[row] <= 1'b0;
      end else if (in_group) begin
        shadow_valid[row] <= write_valid[part];
      end
    end

    always_ff @(posedge clk) begin
      if (in_group) begin
        shadow_x[row] <= write_x[part];
        shadow_y[row] <= write_y[part];
      end
      if (in_group && part == '0) begin
        shadow_ad[row] <= write_ad;
      end
    end
  end

  // REFERENCE ANSWER
  logic [BANK_ROWS-1:0] row_matches;
  logic [2:0] width_hit;
  row_idx_t [2:0] width_row;
  logic entry_hit;
  ad_t entry_ad;
  result_t expect_result;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_reference
    logic [ROW_W-1:0] key;
    logic [ROW_W-1:0] needs_one;
    logic [ROW_W-1:0] needs_zero;

    assign key = search_key[row%MAX_GROUP];
    assign needs_one = shadow_x[row] & ~shadow_y[row];
    assign needs_zero = shadow_y[row] & ~shadow_x[row];
    assign row_matches[row] = shadow_valid[row] && (shadow_x[row] & shadow_y[row]) == '0
        && (key & needs_one) == needs_one && (key & needs_zero) == '0;
  end

  for (genvar width = 0; width <= 2; width++) begin : g_width
    localparam int ROWS = 1 << width;

    always_comb begin
      width_hit[width] = 1'b0;
      width_row[width] = '0;
      for (int entry = BANK_ROWS - ROWS; entry >= 0; entry -= ROWS) begin
        if (&row_matches[entry+:ROWS]) begin
          width_hit[width] = 1'b1;
          width_row[width] = row_idx_t'(entry);
        end
      end
    end
  end

  assign entry_hit = width_hit[width_log2];
  assign entry_ad  = shadow_ad[width_row[width_log2]];

  always_comb begin
    expect_result = '0;
    expect_result.tag = lookup_tag;
    expect_result.route_hit = route_searched && entry_hit;
    expect_result.acl_hit = acl_searched && entry_hit;
    expect_result.next_hop = expect_result.route_hit ? entry_ad[NEXT_HOP_W-1:0] :
                                                     lookup_default_next_hop;
    expect_result.action = expect_result.acl_hit ? entry_ad[ACTION_W-1:0] : lookup_default_action;
  end

  // EXPECTED PIPE
  logic [LOOKUP_LATENCY:STG_MATCH] expect_valid_q;
  result_t [LOOKUP_LATENCY:STG_MATCH] expect_result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[LOOKUP_LATENCY-1:STG_MATCH], lookup_valid};
    end
  end

  always_ff @(posedge clk) begin
    expect_result_q <= {expect_result_q[LOOKUP_LATENCY-1:STG_MATCH], expect_result};
  end

  // PROPERTIES
  result_t result;
  logic latency_ok;
  logic tag_ok;
  logic answer_ok;
  logic checks_ok;

  assign result = m_axis_res_tdata;
  assign latency_ok = m_axis_res_tvalid == expect_valid_q[LOOKUP_LATENCY];
  assign tag_ok = !m_axis_res_tvalid || result.tag == expect_result_q[LOOKUP_LATENCY].tag;
  assign answer_ok = !m_axis_res_tvalid || result == expect_result_q[LOOKUP_LATENCY];
  assign checks_ok = latency_ok && tag_ok && answer_ok;

  lookup_result_latency :
  assert property (@(posedge clk) !rst_n || latency_ok);
  lookup_result_tag :
  assert property (@(posedge clk) !rst_n || tag_ok);
  lookup_answer_at_search :
  assert property (@(posedge clk) !rst_n || answer_ok);

`ifdef FORMAL
  // Associated data takes 16 values in the proof. The code is checked
  // elsewhere, and a wider choice only slows the solver on its XOR trees.
  environment_small_data :
  assume property (@(posedge clk) write_ad[AD_W-1:SMALL_AD_W] == '0);
`endif

  // Banks change tables only while empty, so the map is held here.
  environment_map_stable :
  assume property (@(posedge clk) !rst_n || {map_assigned, map_table} == $past(
      {map_assigned, map_table}
  ));

`ifndef FORMAL
  // SIMULATION FORMS
  sva_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> ##RESULT_DELAY m_axis_res_tvalid);
  sva_lookup_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> ##RESULT_DELAY result.tag == $past(
      lookup_tag, RESULT_DELAY
  ));
  sva_lookup_answer_at_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> ##RESULT_DELAY result == $past(
      expect_result, RESULT_DELAY
  ));
`endif

  // COVER
  // A lookup in the cycle of a write to its winning entry, and the next one
  cover_old_answer :
  cover property (@(posedge clk) rst_n && m_axis_res_tvalid && result.route_hit && $past(
      write_en && write_base == width_row[width_log2] && entry_hit, RESULT_DELAY
  ) && result.next_hop != $past(
      write_ad[NEXT_HOP_W-1:0], RESULT_DELAY
  ));
  cover_new_answer :
  cover property (@(posedge clk) rst_n && m_axis_res_tvalid && result.route_hit && $past(
      write_en && write_base == width_row[width_log2], RESULT_DELAY + 1
  ) && result.next_hop == $past(
      write_ad[NEXT_HOP_W-1:0], RESULT_DELAY + 1
  ) && result.next_hop != $past(
      entry_ad[NEXT_HOP_W-1:0], RESULT_DELAY + 1
  ));

`ifdef FORMAL
  // RESET
  logic formal_start_q = 1'b1;

  always_ff @(posedge clk) begin
    formal_start_q <= 1'b0;
  end

  always_comb begin
    if (formal_start_q) assume (!rst_n);
  end
`endif

endmodule
