// Result assembly and the result stream at the fixed lookup latency.
module sol_result
  import sol_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  lookup_meta_t                  keybld_result_meta_q5,
    input  winner_t                       prio_adram_route_win_q8,
    input  winner_t                       prio_adram_acl_win_q8,
    input  ad_t                           adram_result_route_data_q10,
    input  ad_t                           adram_result_acl_data_q10,
    input  logic                          adram_result_route_err_q10,
    input  logic                          adram_result_acl_err_q10,
    output logic                          m_axis_res_tvalid,
    output logic         [     RES_W-1:0] m_axis_res_tdata,
    output logic         [RES_USER_W-1:0] m_axis_res_tuser,
    output logic         [NUM_TABLES-1:0] result_csr_lookup_q11,
    output logic         [NUM_TABLES-1:0] result_csr_hit_q11,
    output stats_upd_t                    result_stats_upd_q11
);

  typedef struct packed {
    seq_t                  seq;
    logic [TAG_W-1:0]      tag;
    logic                  route_en;
    table_e                route_table;
    logic                  acl_en;
    table_e                acl_table;
    logic [NEXT_HOP_W-1:0] default_next_hop;
    logic [ACTION_W-1:0]   default_action;
    logic [PKT_LEN_W-1:0]  pkt_len;
  } lookup_fields_t;

  // Result word with the counted ids that travel beside it
  typedef struct packed {
    logic [RES_USER_W-1:0] user;
    result_t               data;
  } result_beat_t;

  // Stats update fields without reset
  typedef struct packed {
    seq_t                        seq;
    cnt_id_t [NUM_CNT_KINDS-1:0] id;
    logic    [PKT_LEN_W-1:0]     len;
  } stats_fields_t;

  localparam int FIRST_STAGE = STG_BANK_KEY + 1;
  localparam int LAST_STAGE = LOOKUP_LATENCY;

  if (STG_STATS != STG_AD_FIXED + 1) begin : g_stage_check
    $error("sol_result needs STG_STATS one stage after STG_AD_FIXED");
  end

  // LOOKUP FIELDS TO STAGE 10
  lookup_fields_t fields_q5;
  logic [STG_AD_FIXED:FIRST_STAGE] meta_valid_q;
  lookup_fields_t [STG_AD_FIXED:FIRST_STAGE] fields_q;

  assign fields_q5 = '{
          seq: keybld_result_meta_q5.seq,
          tag: keybld_result_meta_q5.tag,
          route_en: keybld_result_meta_q5.route_en,
          route_table: keybld_result_meta_q5.route_table,
          acl_en: keybld_result_meta_q5.acl_en,
          acl_table: keybld_result_meta_q5.acl_table,
          default_next_hop: keybld_result_meta_q5.default_next_hop,
          default_action: keybld_result_meta_q5.default_action,
          pkt_len: keybld_result_meta_q5.pkt_len
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[STG_AD_FIXED-1:FIRST_STAGE], keybld_result_meta_q5.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (keybld_result_meta_q5.valid) begin
      fields_q[FIRST_STAGE] <= fields_q5;
    end
    for (int stage = FIRST_STAGE + 1; stage <= STG_AD_FIXED; stage++) begin
      if (meta_valid_q[stage-1]) begin
        fields_q[stage] <= fields_q[stage-1];
      end
    end
  end

  // HIT FLAGS TO STAGE 10
  logic route_hit_q9;
  logic acl_hit_q9;
  logic route_hit_q10;
  logic acl_hit_q10;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_hit_q9 <= 1'b0;
      acl_hit_q9 <= 1'b0;
      route_hit_q10 <= 1'b0;
      acl_hit_q10 <= 1'b0;
    end else begin
      route_hit_q9 <= prio_adram_route_win_q8.hit;
      acl_hit_q9 <= prio_adram_acl_win_q8.hit;
      route_hit_q10 <= route_hit_q9;
      acl_hit_q10 <= acl_hit_q9;
    end
  end

  // The winner slots and the next-hop bits above 19 are not used
  logic unused_inputs;

  assign unused_inputs = ^{
          prio_adram_route_win_q8.slot,
          prio_adram_acl_win_q8.slot,
          adram_result_route_data_q10[AD_DATA_W-1:NEXT_HOP_W]
      };

  // ASSEMBLY
  lookup_fields_t fields_q10;
  logic valid_q10;
  logic route_hit;
  logic acl_hit;
  logic route_error;
  logic acl_error;
  logic route_counted;
  logic acl_counted;
  cnt_id_t route_id;
  cnt_id_t acl_id;
  result_beat_t result_d;
  logic [NUM_CNT_KINDS-1:0] stats_win;
  stats_fields_t stats_d;
  logic [NUM_TABLES-1:0] lookup_tables;
  logic [NUM_TABLES-1:0] hit_tables;

  assign fields_q10 = fields_q[STG_AD_FIXED];
  assign valid_q10 = meta_valid_q[STG_AD_FIXED];
  assign route_hit = fields_q10.route_en && route_hit_q10;
  assign acl_hit = fields_q10.acl_en && acl_hit_q10;
  assign route_error = route_hit && adram_result_route_err_q10;
  assign acl_error = acl_hit && adram_result_acl_err_q10;

  always_comb begin
    result_d.user = {acl_id, route_id};
    result_d.data.tag = fields_q10.tag;
    result_d.data.route_hit = route_hit;
    result_d.data.acl_hit = acl_hit;
    result_d.data.route_error = route_error;
    result_d.data.acl_error = acl_error;
    result_d.data.next_hop = fields_q10.default_next_hop;
    if (route_error) begin
      result_d.data.next_hop = '0;
    end else if (route_hit) begin
      result_d.data.next_hop = adram_result_route_data_q10[NEXT_HOP_W-1:0];
    end
    result_d.data.action = fields_q10.default_action;
    if (acl_error) begin
      result_d.data.action = '0;
    end else if (acl_hit) begin
      result_d.data.action = adram_result_acl_data_q10[ACTION_W-1:0];
    end
  end

  // COUNTED IDS
  // The id of a word with an error flag cannot be trusted, so that side
  // counts nothing and shows id 0.
  assign route_counted = route_hit && !adram_result_route_err_q10;
  assign acl_counted = acl_hit && !adram_result_acl_err_q10;
  assign route_id = route_counted ? ad_cnt_id(adram_result_route_data_q10) : '0;
  assign acl_id = acl_counted ? ad_cnt_id(adram_result_acl_data_q10) : '0;

  always_comb begin
    stats_win = '0;
    stats_win[CNT_KIND_ROUTE] = route_counted;
    stats_win[CNT_KIND_ACL] = acl_counted;
    stats_d.seq = fields_q10.seq;
    stats_d.id[CNT_KIND_ROUTE] = route_id;
    stats_d.id[CNT_KIND_ACL] = acl_id;
    stats_d.len = fields_q10.pkt_len;
  end

  always_comb begin
    lookup_tables = '0;
    hit_tables = '0;
    if (fields_q10.route_en) begin
      lookup_tables[fields_q10.route_table] = 1'b1;
    end
    if (fields_q10.acl_en) begin
      lookup_tables[fields_q10.acl_table] = 1'b1;
    end
    if (route_hit) begin
      hit_tables[fields_q10.route_table] = 1'b1;
    end
    if (acl_hit) begin
      hit_tables[fields_q10.acl_table] = 1'b1;
    end
  end

  // STAGE 11 STATS UPDATE
  logic stats_valid_q11;
  logic [NUM_CNT_KINDS-1:0] stats_win_q11;
  stats_fields_t stats_q11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_valid_q11 <= 1'b0;
      stats_win_q11 <= '0;
    end else begin
      stats_valid_q11 <= valid_q10;
      stats_win_q11 <= valid_q10 ? stats_win : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q10) begin
      stats_q11 <= stats_d;
    end
  end

  always_comb begin
    result_stats_upd_q11.valid = stats_valid_q11;
    result_stats_upd_q11.seq = stats_q11.seq;
    result_stats_upd_q11.win = stats_win_q11;
    result_stats_upd_q11.id = stats_q11.id;
    result_stats_upd_q11.len = stats_q11.len;
  end

  // STAGE 11 TO THE PORT
  logic [LAST_STAGE:STG_RESULT] result_valid_q;
  result_beat_t [LAST_STAGE:STG_RESULT] result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= '0;
      result_csr_lookup_q11 <= '0;
      result_csr_hit_q11 <= '0;
    end else begin
      result_valid_q <= {result_valid_q[LAST_STAGE-1:STG_RESULT], valid_q10};
      result_csr_lookup_q11 <= valid_q10 ? lookup_tables : '0;
      result_csr_hit_q11 <= valid_q10 ? hit_tables : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q10) begin
      result_q[STG_RESULT] <= result_d;
    end
    for (int stage = STG_RESULT + 1; stage <= LAST_STAGE; stage++) begin
      if (result_valid_q[stage-1]) begin
        result_q[stage] <= result_q[stage-1];
      end
    end
  end

  assign m_axis_res_tvalid = result_valid_q[LAST_STAGE];
  assign m_axis_res_tdata  = result_q[LAST_STAGE].data;
  assign m_axis_res_tuser  = result_q[LAST_STAGE].user;

endmodule
