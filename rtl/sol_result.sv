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
    output logic         [NUM_TABLES-1:0] result_csr_lookup_q11,
    output logic         [NUM_TABLES-1:0] result_csr_hit_q11
);

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic                  route_en;
    table_e                route_table;
    logic                  acl_en;
    table_e                acl_table;
    logic [NEXT_HOP_W-1:0] default_next_hop;
    logic [ACTION_W-1:0]   default_action;
  } lookup_fields_t;

  localparam int FIRST_STAGE = STG_BANK_KEY + 1;
  localparam int LAST_STAGE = LOOKUP_LATENCY;

  // LOOKUP FIELDS TO STAGE 10
  lookup_fields_t fields_q5;
  logic [STG_AD_FIXED:FIRST_STAGE] meta_valid_q;
  lookup_fields_t [STG_AD_FIXED:FIRST_STAGE] fields_q;

  assign fields_q5 = '{
          tag: keybld_result_meta_q5.tag,
          route_en: keybld_result_meta_q5.route_en,
          route_table: keybld_result_meta_q5.route_table,
          acl_en: keybld_result_meta_q5.acl_en,
          acl_table: keybld_result_meta_q5.acl_table,
          default_next_hop: keybld_result_meta_q5.default_next_hop,
          default_action: keybld_result_meta_q5.default_action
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

  // The sequence number, winner slots and high next-hop bits are not used
  logic unused_inputs;

  assign unused_inputs = ^{
          keybld_result_meta_q5.seq,
          prio_adram_route_win_q8.slot,
          prio_adram_acl_win_q8.slot,
          adram_result_route_data_q10[AD_W-1:NEXT_HOP_W]
      };

  // ASSEMBLY
  lookup_fields_t fields_q10;
  logic valid_q10;
  logic route_hit;
  logic acl_hit;
  logic route_error;
  logic acl_error;
  result_t result_d;
  logic [NUM_TABLES-1:0] lookup_tables;
  logic [NUM_TABLES-1:0] hit_tables;

  assign fields_q10 = fields_q[STG_AD_FIXED];
  assign valid_q10 = meta_valid_q[STG_AD_FIXED];
  assign route_hit = fields_q10.route_en && route_hit_q10;
  assign acl_hit = fields_q10.acl_en && acl_hit_q10;
  assign route_error = route_hit && adram_result_route_err_q10;
  assign acl_error = acl_hit && adram_result_acl_err_q10;

  always_comb begin
    result_d.tag = fields_q10.tag;
    result_d.route_hit = route_hit;
    result_d.acl_hit = acl_hit;
    result_d.route_error = route_error;
    result_d.acl_error = acl_error;
    result_d.next_hop = fields_q10.default_next_hop;
    if (route_error) begin
      result_d.next_hop = '0;
    end else if (route_hit) begin
      result_d.next_hop = adram_result_route_data_q10[NEXT_HOP_W-1:0];
    end
    result_d.action = fields_q10.default_action;
    if (acl_error) begin
      result_d.action = '0;
    end else if (acl_hit) begin
      result_d.action = adram_result_acl_data_q10[ACTION_W-1:0];
    end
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

  // STAGE 11 TO THE PORT
  logic [LAST_STAGE:STG_RESULT] result_valid_q;
  result_t [LAST_STAGE:STG_RESULT] result_q;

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
  assign m_axis_res_tdata  = result_q[LAST_STAGE];

endmodule
