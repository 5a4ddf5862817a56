// Proof harness of the result stage latency and field alignment.
module sol_fv_result
  import sol_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     lookup_valid,
    input logic    [     TAG_W-1:0] lookup_tag,
    input logic                     lookup_route_en,
    input table_e                   lookup_route_table,
    input logic                     lookup_acl_en,
    input table_e                   lookup_acl_table,
    input logic    [NEXT_HOP_W-1:0] lookup_default_next_hop,
    input logic    [  ACTION_W-1:0] lookup_default_action,
    input winner_t                  route_win,
    input winner_t                  acl_win,
    input ad_t                      route_data,
    input ad_t                      acl_data,
    input logic                     route_error,
    input logic                     acl_error
);
  localparam int RESULT_DELAY = LOOKUP_LATENCY - STG_BANK_KEY;

  // DESIGN
  lookup_meta_t keybld_result_meta_q5;
  logic m_axis_res_tvalid;
  logic [RES_W-1:0] m_axis_res_tdata;
  logic [NUM_TABLES-1:0] result_csr_lookup_q11;
  logic [NUM_TABLES-1:0] result_csr_hit_q11;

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

  sol_result u_result (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .keybld_result_meta_q5      (keybld_result_meta_q5),
      .prio_adram_route_win_q8    (route_win),
      .prio_adram_acl_win_q8      (acl_win),
      .adram_result_route_data_q10(route_data),
      .adram_result_acl_data_q10  (acl_data),
      .adram_result_route_err_q10 (route_error),
      .adram_result_acl_err_q10   (acl_error),
      .m_axis_res_tvalid          (m_axis_res_tvalid),
      .m_axis_res_tdata           (m_axis_res_tdata),
      .result_csr_lookup_q11      (result_csr_lookup_q11),
      .result_csr_hit_q11         (result_csr_hit_q11)
  );

  // LOOKUP PIPE TO STAGE 10
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic                  route_en;
    table_e                route_table;
    logic                  acl_en;
    table_e                acl_table;
    logic [NEXT_HOP_W-1:0] default_next_hop;
    logic [ACTION_W-1:0]   default_action;
  } lookup_t;

  logic [STG_AD_FIXED:STG_MATCH] lookup_valid_q;
  lookup_t [STG_AD_FIXED:STG_MATCH] lookup_q;
  logic [STG_AD_FIXED:STG_AD_DATA] route_hit_q;
  logic [STG_AD_FIXED:STG_AD_DATA] acl_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= '0;
      route_hit_q <= '0;
      acl_hit_q <= '0;
    end else begin
      lookup_valid_q <= {lookup_valid_q[STG_AD_FIXED-1:STG_MATCH], lookup_valid};
      route_hit_q <= {route_hit_q[STG_AD_FIXED-1:STG_AD_DATA], route_win.hit};
      acl_hit_q <= {acl_hit_q[STG_AD_FIXED-1:STG_AD_DATA], acl_win.hit};
    end
  end

  always_ff @(posedge clk) begin
    lookup_q <= {
      lookup_q[STG_AD_FIXED-1:STG_MATCH],
      lookup_t
'{
          tag: lookup_tag,
          route_en: lookup_route_en,
          route_table: lookup_route_table,
          acl_en: lookup_acl_en,
          acl_table: lookup_acl_table,
          default_next_hop: lookup_default_next_hop,
          default_action: lookup_default_action
      }
    };
  end

  // REFERENCE RESULT
  // A hit counts only for a searched table, and an uncorrectable word gives
  // zero data in place of the default.
  lookup_t lookup;
  result_t expect_result;
  logic [NUM_TABLES-1:0] expect_lookups;
  logic [NUM_TABLES-1:0] expect_hits;

  assign lookup = lookup_q[STG_AD_FIXED];

  always_comb begin
    expect_result = '0;
    expect_result.tag = lookup.tag;
    expect_result.route_hit = lookup.route_en && route_hit_q[STG_AD_FIXED];
    expect_result.acl_hit = lookup.acl_en && acl_hit_q[STG_AD_FIXED];
    expect_result.route_error = expect_result.route_hit && route_error;
    expect_result.acl_error = expect_result.acl_hit && acl_error;

    if (!expect_result.route_hit) begin
      expect_result.next_hop = lookup.default_next_hop;
    end else if (!route_error) begin
      expect_result.next_hop = route_data[NEXT_HOP_W-1:0];
    end

    if (!expect_result.acl_hit) begin
      expect_result.action = lookup.default_action;
    end else if (!acl_error) begin
      expect_result.action = acl_data[ACTION_W-1:0];
    end
  end

  always_comb begin
    expect_lookups = '0;
    expect_hits = '0;
    if (lookup_valid_q[STG_AD_FIXED]) begin
      expect_lookups = NUM_TABLES'((lookup.route_en ? 1 << lookup.route_table : 0)
          | (lookup.acl_en ? 1 << lookup.acl_table : 0));
      expect_hits = NUM_TABLES'((expect_result.route_hit ? 1 << lookup.route_table : 0)
          | (expect_result.acl_hit ? 1 << lookup.acl_table : 0));
    end
  end

  // RESULT PIPE TO THE PORT
  logic [LOOKUP_LATENCY:STG_RESULT] expect_valid_q;
  result_t [LOOKUP_LATENCY:STG_RESULT] expect_result_q;
  logic [NUM_TABLES-1:0] expect_lookups_q11;
  logic [NUM_TABLES-1:0] expect_hits_q11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_valid_q <= '0;
      expect_lookups_q11 <= '0;
      expect_hits_q11 <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[LOOKUP_LATENCY-1:STG_RESULT], lookup_valid_q[STG_AD_FIXED]};
      expect_lookups_q11 <= expect_lookups;
      expect_hits_q11 <= expect_hits;
    end
  end

  always_ff @(posedge clk) begin
    expect_result_q <= {expect_result_q[LOOKUP_LATENCY-1:STG_RESULT], expect_result};
  end

  // PROPERTIES
  result_t result;
  logic latency_ok;
  logic tag_ok;
  logic fields_ok;
  logic events_ok;
  logic checks_ok;

  assign result = m_axis_res_tdata;
  assign latency_ok = m_axis_res_tvalid == expect_valid_q[LOOKUP_LATENCY];
  assign tag_ok = !m_axis_res_tvalid || result.tag == expect_result_q[LOOKUP_LATENCY].tag;
  assign fields_ok = !m_axis_res_tvalid || result == expect_result_q[LOOKUP_LATENCY];
  assign events_ok = result_csr_lookup_q11 == expect_lookups_q11
      && result_csr_hit_q11 == expect_hits_q11;
  assign checks_ok = latency_ok && tag_ok && fields_ok && events_ok;

  result_latency :
  assert property (@(posedge clk) !rst_n || latency_ok);
  result_tag :
  assert property (@(posedge clk) !rst_n || tag_ok);
  result_fields :
  assert property (@(posedge clk) !rst_n || fields_ok);
  result_counter_events :
  assert property (@(posedge clk) !rst_n || events_ok);

`ifndef FORMAL
  // SIMULATION FORMS
  sva_result_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> ##RESULT_DELAY m_axis_res_tvalid);
  sva_result_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_res_tvalid |-> $past(
      lookup_valid, RESULT_DELAY
  ));
  sva_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> ##RESULT_DELAY result.tag == $past(
      lookup_tag, RESULT_DELAY
  ));
  sva_result_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid_q[STG_AD_FIXED] |-> ##(LOOKUP_LATENCY - STG_AD_FIXED)
      result == $past(
      expect_result, LOOKUP_LATENCY - STG_AD_FIXED
  ));
`endif

  // COVER
  cover_back_to_back :
  cover property (@(posedge clk) rst_n && m_axis_res_tvalid && $past(
      m_axis_res_tvalid
  ) && result.route_hit && result.acl_error);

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
