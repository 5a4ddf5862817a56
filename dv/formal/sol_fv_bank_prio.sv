// Proof harness of one bank and the priority encoder against a shadow copy of the rows.
module sol_fv_bank_prio
  import sol_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 search_en,
    input logic      [MAX_GROUP-1:0][ROW_W-1:0] search_key,
    input logic                                 map_assigned,
    input table_e                               map_table,
    input bank_idx_t                            map_rank,
    input logic                                 write_en,
    input row_idx_t                             write_row,
    input logic      [          1:0]            write_width_log2,
    input logic      [MAX_GROUP-1:0]            write_valid,
    input logic      [MAX_GROUP-1:0][ROW_W-1:0] write_x,
    input logic      [MAX_GROUP-1:0][ROW_W-1:0] write_y,
    input logic                                 write_parity_invert
);
  localparam int LANE_W = $clog2(MAX_GROUP);

  // ENVIRONMENT
  // The row is aligned here rather than assumed, so every free row is legal.
  bank_key_t keybld_bank_key_q5;
  bank_write_t writer_bank_write;
  bank_map_t bankmap_prio_map_q5;
  bank_map_t bankmap_prio_map_q6;
  bank_map_t bankmap_prio_map_q7;
  logic [LANE_W-1:0] write_mask;
  row_idx_t write_base;

  assign write_mask = LANE_W'((1 << write_width_log2) - 1);
  assign write_base = write_row & ~row_idx_t'(write_mask);

  assign keybld_bank_key_q5.en = search_en;
  assign keybld_bank_key_q5.lane = search_key;

  always_comb begin
    writer_bank_write = '0;
    writer_bank_write.en = write_en;
    writer_bank_write.slot.row = write_base;
    writer_bank_write.width_log2 = write_width_log2;
    writer_bank_write.valid = write_valid;
    writer_bank_write.x = write_x;
    writer_bank_write.y = write_y;
    writer_bank_write.parity_invert = write_parity_invert;
  end

  assign bankmap_prio_map_q5[0] = '{assigned: map_assigned, table_id: map_table, rank: map_rank};

  // Each lookup keeps the map of its search through the later stages.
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

  // SHADOW ROWS
  // Updated at the edge that ends the write cycle, so a search in that
  // cycle is compared against the rows as they were before the write.
  logic [BANK_ROWS-1:0] shadow_valid;
  logic [BANK_ROWS-1:0][ROW_W-1:0] shadow_x;
  logic [BANK_ROWS-1:0][ROW_W-1:0] shadow_y;

  // Row base + i of a group takes entry row i.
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
    end
  end

  // REFERENCE SEARCH
  // Pair 10 needs key 1, 01 needs key 0, 00 takes either and 11 nothing.
  logic [BANK_ROWS-1:0] expect_rows;
  logic [1:0] search_width_log2;
  logic search_route;
  logic expect_hit;
  row_idx_t expect_row;

  for (genvar row = 0; row < BANK_ROWS; row++) begin : g_reference
    logic [ROW_W-1:0] key;
    logic [ROW_W-1:0] needs_one;
    logic [ROW_W-1:0] needs_zero;

    assign key = search_key[row%MAX_GROUP];
    assign needs_one = shadow_x[row] & ~shadow_y[row];
    assign needs_zero = shadow_y[row] & ~shadow_x[row];
    assign expect_rows[row] = search_en && shadow_valid[row] && (shadow_x[row] & shadow_y[row]) == '0
        && (key & needs_one) == needs_one && (key & needs_zero) == '0;
  end

  assign search_width_log2 = map_table == TBL_R4 ? 2'd0 : map_table == TBL_A6 ? 2'd2 : 2'd1;
  assign search_route = map_table == TBL_R4 || map_table == TBL_R6;

  // First entry of every width, the table then picks one
  logic [2:0] width_hit;
  row_idx_t [2:0] width_row;

  for (genvar width = 0; width <= 2; width++) begin : g_width
    localparam int ROWS = 1 << width;

    always_comb begin
      width_hit[width] = 1'b0;
      width_row[width] = '0;
      for (int entry = BANK_ROWS - ROWS; entry >= 0; entry -= ROWS) begin
        if (&expect_rows[entry+:ROWS]) begin
          width_hit[width] = 1'b1;
          width_row[width] = row_idx_t'(entry);
        end
      end
    end
  end

  assign expect_hit = width_hit[search_width_log2];
  assign expect_row = width_row[search_width_log2];

  // EXPECTED PIPE
  logic [BANK_ROWS-1:0] expect_rows_q6;
  logic [STG_WINNER:STG_MATCH] expect_valid_q;
  logic [STG_WINNER:STG_MATCH] expect_route_q;
  logic [STG_WINNER:STG_MATCH] expect_acl_q;
  row_idx_t [STG_WINNER:STG_MATCH] expect_row_q;
  logic expect_route_hit;
  logic expect_acl_hit;

  assign expect_route_hit = search_en && map_assigned && expect_hit && search_route;
  assign expect_acl_hit   = search_en && map_assigned && expect_hit && !search_route;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_rows_q6 <= '0;
      expect_valid_q <= '0;
      expect_route_q <= '0;
      expect_acl_q   <= '0;
      expect_row_q   <= '0;
    end else begin
      expect_rows_q6 <= expect_rows;
      expect_valid_q <= {expect_valid_q[STG_WINNER-1:STG_MATCH], 1'b1};
      expect_route_q <= {expect_route_q[STG_WINNER-1:STG_MATCH], expect_route_hit};
      expect_acl_q   <= {expect_acl_q[STG_WINNER-1:STG_MATCH], expect_acl_hit};
      expect_row_q   <= {expect_row_q[STG_WINNER-1:STG_MATCH], expect_row};
    end
  end

  // PROPERTIES
  // The valid bits mark stages that hold a cycle searched after reset.
  logic match_ok;
  logic route_ok;
  logic acl_ok;
  logic unassigned_ok;

  assign match_ok = !expect_valid_q[STG_MATCH] || bank_prio_match_q6[0] == expect_rows_q6;
  assign route_ok = !expect_valid_q[STG_WINNER]
      || (prio_adram_route_win_q8.hit == expect_route_q[STG_WINNER]
          && (!expect_route_q[STG_WINNER]
              || prio_adram_route_win_q8.slot == slot_t
'{bank: '0, row: expect_row_q[STG_WINNER]}
      ));
  assign acl_ok = !expect_valid_q[STG_WINNER]
      || (prio_adram_acl_win_q8.hit == expect_acl_q[STG_WINNER]
          && (!expect_acl_q[STG_WINNER]
              || prio_adram_acl_win_q8.slot == slot_t
'{bank: '0, row: expect_row_q[STG_WINNER]}
      ));

  // The unassigned check does not use the reference search.
  logic [STG_WINNER:STG_MATCH] unassigned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unassigned_q <= '0;
    end else begin
      unassigned_q <= {unassigned_q[STG_WINNER-1:STG_MATCH], !map_assigned};
    end
  end

  assign unassigned_ok = !unassigned_q[STG_WINNER]
      || (!prio_adram_route_win_q8.hit && !prio_adram_acl_win_q8.hit);

  logic checks_ok;

  assign checks_ok = match_ok && route_ok && acl_ok && unassigned_ok;

  bank_match_old_rows :
  assert property (@(posedge clk) !rst_n || match_ok);
  bank_route_first_match :
  assert property (@(posedge clk) !rst_n || route_ok);
  bank_acl_first_match :
  assert property (@(posedge clk) !rst_n || acl_ok);
  bank_unassigned_no_win :
  assert property (@(posedge clk) !rst_n || unassigned_ok);

  environment_width :
  assume property (@(posedge clk) write_width_log2 <= 2'd2);

`ifndef FORMAL
  // SIMULATION FORMS
  sva_match_old_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid_q[STG_MATCH] |-> bank_prio_match_q6[0] == expect_rows_q6);
  sva_route_first_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_en && map_assigned && search_route && expect_hit |-> ##(STG_WINNER - STG_BANK_KEY)
      prio_adram_route_win_q8.hit && prio_adram_route_win_q8.slot.row == $past(
      expect_row, STG_WINNER - STG_BANK_KEY
  ));
  sva_acl_first_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_en && map_assigned && !search_route && expect_hit |-> ##(STG_WINNER - STG_BANK_KEY)
      prio_adram_acl_win_q8.hit && prio_adram_acl_win_q8.slot.row == $past(
      expect_row, STG_WINNER - STG_BANK_KEY
  ));
  sva_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(search_en && map_assigned && expect_hit) |-> ##(STG_WINNER - STG_BANK_KEY)
      !prio_adram_route_win_q8.hit && !prio_adram_acl_win_q8.hit);
  sva_unassigned_no_win :
  assert property (@(posedge clk) disable iff (!rst_n)
      !map_assigned |-> ##(STG_WINNER - STG_BANK_KEY)
      !prio_adram_route_win_q8.hit && !prio_adram_acl_win_q8.hit);
`endif

  // COVER
  for (genvar width = 0; width <= 2; width++) begin : g_cover
    cover_hit :
    cover property (@(posedge clk) rst_n && expect_valid_q[STG_WINNER]
        && (expect_route_q[STG_WINNER] || expect_acl_q[STG_WINNER])
        && $past(
        search_width_log2, STG_WINNER - STG_BANK_KEY
    ) == 2'(width) && expect_row_q[STG_WINNER] != '0);
  end

  cover_write_meets_search :
  cover property (@(posedge clk) rst_n && search_en && write_en && map_assigned
      && expect_rows != '0 && (write_base == expect_row));

`ifdef FORMAL
  // RESET
  // The first cycle is in reset. Later resets stay free.
  logic formal_start_q = 1'b1;

  always_ff @(posedge clk) begin
    formal_start_q <= 1'b0;
  end

  always_comb begin
    if (formal_start_q) assume (!rst_n);
  end
`endif

endmodule
