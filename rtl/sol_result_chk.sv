// Assertions of sol_result.
// Checkers sample rst_n in disable iff, which the flops use asynchronously.
// verilator lint_off SYNCASYNCNET
module sol_result_chk
  import sol_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  meta_valid_q5,
    input logic                  m_axis_res_tvalid,
    input logic [     RES_W-1:0] m_axis_res_tdata,
    input logic [RES_USER_W-1:0] m_axis_res_tuser,
    input logic [NUM_TABLES-1:0] result_csr_lookup_q11,
    input logic [NUM_TABLES-1:0] result_csr_hit_q11,
    input stats_upd_t            result_stats_upd_q11
);

  localparam int DISTANCE = LOOKUP_LATENCY - STG_BANK_KEY;

  result_t result;
  cnt_id_t route_user_id;
  cnt_id_t acl_user_id;
  logic [DISTANCE-1:0] expected_valid_q;
  logic unused_tag;

  assign result = m_axis_res_tdata;
  assign {acl_user_id, route_user_id} = m_axis_res_tuser;
  assign unused_tag = ^result.tag;

  // LATENCY
  // Stage-5 valids counted through the checker's own delay line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_valid_q <= '0;
    end else begin
      expected_valid_q <= {expected_valid_q[DISTANCE-2:0], meta_valid_q5};
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_fixed_latency :
  assert property (m_axis_res_tvalid == expected_valid_q[DISTANCE-1]);

  // RESULT CONTENTS
  a_tvalid_known :
  assert property (!$isunknown(m_axis_res_tvalid));

  a_tdata_known :
  assert property (m_axis_res_tvalid |-> !$isunknown(m_axis_res_tdata));

  a_route_error :
  assert property (m_axis_res_tvalid && result.route_error |-> result.route_hit && result.next_hop == '0);

  a_acl_error :
  assert property (m_axis_res_tvalid && result.acl_error |-> result.acl_hit && result.action == '0);

  // COUNTED IDS
  a_tuser_known :
  assert property (m_axis_res_tvalid |-> !$isunknown(m_axis_res_tuser));

  a_route_id_counted :
  assert property (m_axis_res_tvalid && !(result.route_hit && !result.route_error)
                   |-> route_user_id == '0);

  a_acl_id_counted :
  assert property (m_axis_res_tvalid && !(result.acl_hit && !result.acl_error)
                   |-> acl_user_id == '0);

  // STATS UPDATE
  a_stats_stage :
  assert property (result_stats_upd_q11.valid == expected_valid_q[STG_STATS-STG_BANK_KEY-1]);

  a_stats_known :
  assert property (!$isunknown({result_stats_upd_q11.valid, result_stats_upd_q11.win}));

  a_stats_fields_known :
  assert property (result_stats_upd_q11.valid |-> !$isunknown(result_stats_upd_q11));

  a_stats_win_valid :
  assert property (!result_stats_upd_q11.valid |-> result_stats_upd_q11.win == '0);

  a_stats_win_is_hit :
  assert property (result_stats_upd_q11.win[CNT_KIND_ROUTE] |-> result_stats_upd_q11.valid
                   && result_csr_hit_q11[TBL_R4 +: 2] != '0);

  a_stats_acl_win_is_hit :
  assert property (result_stats_upd_q11.win[CNT_KIND_ACL] |-> result_stats_upd_q11.valid
                   && result_csr_hit_q11[TBL_A4 +: 2] != '0);

  // The stats update and the result of one lookup name the same ids
  a_stats_matches_tuser :
  assert property (result_stats_upd_q11.valid |-> ##(LOOKUP_LATENCY - STG_STATS)
                   m_axis_res_tuser == $past(result_stats_upd_q11.id, LOOKUP_LATENCY - STG_STATS));

  // COUNTER EVENTS
  a_hit_is_lookup :
  assert property ((result_csr_hit_q11 & ~result_csr_lookup_q11) == '0);

  a_events_known :
  assert property (!$isunknown({result_csr_lookup_q11, result_csr_hit_q11}));

endmodule

bind sol_result sol_result_chk u_sol_result_chk (
    .*,
    .meta_valid_q5(keybld_result_meta_q5.valid)
);

// verilator lint_on SYNCASYNCNET
