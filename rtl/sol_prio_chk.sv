// Bound assertions of the priority encoders and the merge.
module sol_prio_chk
  import sol_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic      [NUM_BANKS-1:0][BANK_ROWS-1:0] bank_prio_match_q6,
    input bank_map_t                                bankmap_prio_map_q6,
    input bank_map_t                                bankmap_prio_map_q7,
    input logic      [NUM_BANKS-1:0]                encoder_merge_hit_q7,
    input row_idx_t                                 encoder_merge_row_q7   [NUM_BANKS],
    input winner_t                                  prio_adram_route_win_q8,
    input winner_t                                  prio_adram_acl_win_q8
);
  function automatic logic group_aligned(row_idx_t row, table_e table_id);
    return (int'(row) & ((1 << table_width_log2(table_id)) - 1)) == 0;
  endfunction

  function automatic logic group_matched(logic [BANK_ROWS-1:0] match, row_idx_t base,
                                         table_e table_id);
    logic all_rows;
    all_rows = 1'b1;
    for (int offset = 0; offset < (1 << table_width_log2(table_id)); offset++) begin
      all_rows &= match[int'(base)+offset];
    end
    return all_rows;
  endfunction

  // Whether a bank of the given kind hit with a rank below the limit
  function automatic logic hit_below(logic [NUM_BANKS-1:0] hit, bank_map_t map, logic acl,
                                     int limit);
    logic found;
    found = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (hit[bank] && map[bank].assigned
          && ((map[bank].table_id == TBL_A4) || (map[bank].table_id == TBL_A6)) == acl
          && int'(map[bank].rank) < limit) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // STAGE COPIES
  logic [NUM_BANKS-1:0][BANK_ROWS-1:0] encoder_match_q7;
  bank_map_t encoder_map_q7;
  bank_map_t merge_map_q8;
  logic [NUM_BANKS-1:0] encoder_hit_q8;
  row_idx_t encoder_row_q8[NUM_BANKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      encoder_match_q7 <= '0;
      encoder_map_q7 <= '0;
      merge_map_q8 <= '0;
      encoder_hit_q8 <= '0;
    end else begin
      encoder_match_q7 <= bank_prio_match_q6;
      encoder_map_q7 <= bankmap_prio_map_q6;
      merge_map_q8 <= bankmap_prio_map_q7;
      encoder_hit_q8 <= encoder_merge_hit_q7;
    end
  end

  always_ff @(posedge clk) begin
    encoder_row_q8 <= encoder_merge_row_q7;
  end

  // PER-BANK ENCODERS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    encoder_hit_assigned :
    assert property (@(posedge clk) disable iff (!rst_n)
        encoder_merge_hit_q7[bank] |-> encoder_map_q7[bank].assigned)
    else $error("bank %0d hit while unassigned", bank);

    encoder_hit_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
        encoder_merge_hit_q7[bank]
        |-> group_aligned(
        encoder_merge_row_q7[bank], encoder_map_q7[bank].table_id
    ))
    else $error("bank %0d hit on an unaligned row", bank);

    encoder_hit_matched :
    assert property (@(posedge clk) disable iff (!rst_n)
        encoder_merge_hit_q7[bank] |-> group_matched(
        encoder_match_q7[bank], encoder_merge_row_q7[bank], encoder_map_q7[bank].table_id
    ))
    else $error("bank %0d hit without a matching group", bank);
  end

  // WINNERS
  winner_t winner_q8[2];

  assign winner_q8[0] = prio_adram_route_win_q8;
  assign winner_q8[1] = prio_adram_acl_win_q8;

  hits_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {prio_adram_route_win_q8.hit, prio_adram_acl_win_q8.hit}
  ))
  else $error("unknown winner hit");

  for (genvar kind = 0; kind < 2; kind++) begin : gen_kind
    winner_t winner;
    bank_map_entry_t entry;
    logic kind_matches;

    assign winner = winner_q8[kind];
    assign entry = merge_map_q8[winner.slot.bank];
    assign kind_matches = ((entry.table_id == TBL_A4) || (entry.table_id == TBL_A6)) == (kind == 1);

    winner_known :
    assert property (@(posedge clk) disable iff (!rst_n) winner.hit |-> !$isunknown(
        winner.slot
    ) && int'(winner.slot.bank) < NUM_BANKS)
    else $error("winner %0d with an unknown or missing bank", kind);

    winner_assigned :
    assert property (@(posedge clk) disable iff (!rst_n)
        winner.hit |-> entry.assigned && kind_matches)
    else $error("winner %0d in a bank not assigned to its kind of table", kind);

    winner_aligned :
    assert property (@(posedge clk) disable iff (!rst_n) winner.hit |-> group_aligned(
        winner.slot.row, entry.table_id
    ))
    else $error("winner %0d on a row unaligned to its table", kind);

    winner_from_encoder :
    assert property (@(posedge clk) disable iff (!rst_n)
        winner.hit |-> encoder_hit_q8[winner.slot.bank]
        && encoder_row_q8[winner.slot.bank] == winner.slot.row)
    else $error("winner %0d not reported by its bank encoder", kind);

    winner_first :
    assert property (@(posedge clk) disable iff (!rst_n) winner.hit |-> !hit_below(
        encoder_hit_q8, merge_map_q8, kind == 1, int'(entry.rank)
    ))
    else $error("winner %0d is not the first hit bank in table order", kind);

    miss_only_without_hit :
    assert property (@(posedge clk) disable iff (!rst_n) !winner.hit |-> !hit_below(
        encoder_hit_q8, merge_map_q8, kind == 1, NUM_BANKS
    ))
    else $error("winner %0d missed a hit bank", kind);
  end

endmodule

bind sol_prio sol_prio_chk u_sol_prio_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .bank_prio_match_q6     (bank_prio_match_q6),
    .bankmap_prio_map_q6    (bankmap_prio_map_q6),
    .bankmap_prio_map_q7    (bankmap_prio_map_q7),
    .encoder_merge_hit_q7   (encoder_merge_hit_q7),
    .encoder_merge_row_q7   (encoder_merge_row_q7),
    .prio_adram_route_win_q8(prio_adram_route_win_q8),
    .prio_adram_acl_win_q8  (prio_adram_acl_win_q8)
);
