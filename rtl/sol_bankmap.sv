// Bank-to-table map, switched by bank moves at a lookup boundary.
module sol_bankmap
  import sol_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            cmd_bankmap_move_valid,
    output logic            bankmap_cmd_move_ready,
    input  bank_idx_t       cmd_bankmap_move_bank,
    input  logic      [2:0] cmd_bankmap_move_dest,
    input  bank_idx_t       cmd_bankmap_move_rank,
    output logic            bankmap_cmd_move_done,
    output seq_t            bankmap_cmd_move_stamp,
    input  logic            keybld_bankmap_valid_q4,
    output bank_map_t       bankmap_keybld_map,
    output bank_map_t       bankmap_prio_map_q6,
    output bank_map_t       bankmap_prio_map_q7,
    output bank_map_t       bankmap_cmd_map,
    output bank_map_t       bankmap_csr_map
);

  localparam int COUNT_W = $clog2(NUM_BANKS + 1);

  // LOOKUP COUNT
  seq_t lookup_count_q;
  seq_t lookup_count_next;

  assign lookup_count_next = lookup_count_q + SEQ_W'(keybld_bankmap_valid_q4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_count_q <= SEQ_START;
    end else begin
      lookup_count_q <= lookup_count_next;
    end
  end

  // MOVE REQUEST
  logic            move_busy_q;
  logic            move_accept;
  logic            move_req_q;  // request registered, rank not yet resolved
  logic            move_prep_q;  // rank resolved, switch at the next edge
  bank_idx_t       move_bank_q;
  logic      [2:0] move_dest_q;
  bank_idx_t       move_rank_q;

  assign bankmap_cmd_move_ready = !move_busy_q;
  assign move_accept = cmd_bankmap_move_valid && !move_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_busy_q <= 1'b0;
      move_req_q  <= 1'b0;
      move_prep_q <= 1'b0;
    end else begin
      move_req_q  <= move_accept;
      move_prep_q <= move_req_q;
      if (move_accept) begin
        move_busy_q <= 1'b1;
      end else if (move_prep_q) begin
        move_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_bank_q <= '0;
      move_dest_q <= BANK_DEST_NONE;
      move_rank_q <= '0;
    end else if (move_accept) begin
      move_bank_q <= cmd_bankmap_move_bank;
      move_dest_q <= cmd_bankmap_move_dest;
      move_rank_q <= cmd_bankmap_move_rank;
    end
  end

  // RANK RESOLVE
  bank_map_t                     map_q;
  bank_map_entry_t               mover;
  logic                          dest_is_table;
  table_e                        dest_table;
  logic            [COUNT_W-1:0] dest_banks;  // banks of the destination, mover excluded
  bank_idx_t                     insert_rank;
  logic                          leave_q;
  table_e                        leave_table_q;
  bank_idx_t                     leave_rank_q;
  logic                          join_q;
  table_e                        join_table_q;
  bank_idx_t                     join_rank_q;

  assign mover = map_q[move_bank_q];
  assign dest_is_table = !move_dest_q[2];
  assign dest_table = table_e'(move_dest_q[1:0]);

  always_comb begin
    dest_banks = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_idx_t'(bank) != move_bank_q && map_q[bank].assigned
          && map_q[bank].table_id == dest_table) begin
        dest_banks = dest_banks + 1'b1;
      end
    end
  end

  assign insert_rank = (COUNT_W'(move_rank_q) < dest_banks) ? move_rank_q : BANK_W'(dest_banks);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_q       <= 1'b0;
      leave_table_q <= TBL_R4;
      leave_rank_q  <= '0;
      join_q        <= 1'b0;
      join_table_q  <= TBL_R4;
      join_rank_q   <= '0;
    end else if (move_req_q) begin
      leave_q       <= mover.assigned;
      leave_table_q <= mover.table_id;
      leave_rank_q  <= mover.rank;
      join_q        <= dest_is_table;
      join_table_q  <= dest_table;
      join_rank_q   <= insert_rank;
    end
  end

  // MAP SWITCH
  // Every other bank first closes the gap the mover leaves and then opens
  // one at its new rank, so a move within one table is a re-rank.
  bank_map_t map_next;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_idx_t rank_closed;
      map_next[bank] = map_q[bank];
      rank_closed = map_q[bank].rank;
      if (bank_idx_t'(bank) == move_bank_q) begin
        map_next[bank].assigned = join_q;
        map_next[bank].table_id = join_q ? join_table_q : TBL_R4;
        map_next[bank].rank = join_q ? join_rank_q : '0;
      end else if (map_q[bank].assigned) begin
        if (leave_q && map_q[bank].table_id == leave_table_q
            && map_q[bank].rank > leave_rank_q) begin
          rank_closed = map_q[bank].rank - 1'b1;
        end
        if (join_q && map_q[bank].table_id == join_table_q && rank_closed >= join_rank_q) begin
          map_next[bank].rank = rank_closed + 1'b1;
        end else begin
          map_next[bank].rank = rank_closed;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q <= '0;
    end else if (move_prep_q) begin
      map_q <= map_next;
    end
  end

  // The stamp counts the lookups in stage 4 up to the switch edge, so the
  // first lookup that reads the new map carries exactly this number.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bankmap_cmd_move_done  <= 1'b0;
      bankmap_cmd_move_stamp <= '0;
    end else begin
      bankmap_cmd_move_done <= move_prep_q;
      if (move_prep_q) begin
        bankmap_cmd_move_stamp <= lookup_count_next;
      end
    end
  end

  // STAGE COPIES
  bank_map_t map_q5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_q5              <= '0;
      bankmap_prio_map_q6 <= '0;
      bankmap_prio_map_q7 <= '0;
    end else begin
      map_q5              <= map_q;
      bankmap_prio_map_q6 <= map_q5;
      bankmap_prio_map_q7 <= bankmap_prio_map_q6;
    end
  end

  assign bankmap_keybld_map = map_q;
  assign bankmap_cmd_map = map_q;
  assign bankmap_csr_map = map_q;

endmodule
