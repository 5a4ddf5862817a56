// Priority testbench top with flat ports and the stage 7 bank map copy.
module sol_prio_tb
  import sol_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic      [NUM_BANKS*BANK_ROWS-1:0] match,
    input  logic      [  $bits(bank_map_t)-1:0] bank_map,
    output logic                                route_hit,
    output bank_idx_t                           route_bank,
    output row_idx_t                            route_row,
    output logic                                acl_hit,
    output bank_idx_t                           acl_bank,
    output row_idx_t                            acl_row
);
  bank_map_t bankmap_prio_map_q6;
  bank_map_t bankmap_prio_map_q7;
  winner_t   prio_adram_route_win_q8;
  winner_t   prio_adram_acl_win_q8;

  // The bank map unit delays its copy by one stage for the merge
  assign bankmap_prio_map_q6 = bank_map;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bankmap_prio_map_q7 <= '0;
    end else begin
      bankmap_prio_map_q7 <= bankmap_prio_map_q6;
    end
  end

  sol_prio u_prio (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .bank_prio_match_q6     (match),
      .bankmap_prio_map_q6    (bankmap_prio_map_q6),
      .bankmap_prio_map_q7    (bankmap_prio_map_q7),
      .prio_adram_route_win_q8(prio_adram_route_win_q8),
      .prio_adram_acl_win_q8  (prio_adram_acl_win_q8)
  );

  assign route_hit = prio_adram_route_win_q8.hit;
  assign route_bank = prio_adram_route_win_q8.slot.bank;
  assign route_row = prio_adram_route_win_q8.slot.row;
  assign acl_hit = prio_adram_acl_win_q8.hit;
  assign acl_bank = prio_adram_acl_win_q8.slot.bank;
  assign acl_row = prio_adram_acl_win_q8.slot.row;

endmodule
