// BANK_MOVE sequencer: rank, source checks, map switch, slides and renumber.
module sol_cmd_move
  import sol_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            cmd_move_start,
    input  bank_idx_t                       cmd_move_bank,
    input  logic           [           2:0] cmd_move_dest,
    input  bank_idx_t                       cmd_move_rank,              // saturated command rank
    input  logic           [NUM_TABLES-1:0] cmd_move_managed,
    input  logic           [NUM_TABLES-1:0] cmd_move_table_used,
    input  bank_map_t                       bankmap_cmd_map,
    input  route_pos_t     [           1:0] plo_cmd_pool_first,         // A4, A6
    input  route_pos_t     [           1:0] plo_cmd_pool_end,
    input  route_pos_t     [           1:0] cao_cmd_pool_first,         // R4, R6
    input  route_pos_t     [           1:0] cao_cmd_pool_end,
    output logic                            move_writer_op_valid,
    input  logic                            writer_move_op_ready,
    output slot_op_t                        move_writer_op,
    input  logic                            writer_move_resp_valid,
    input  slot_status_e                    writer_move_resp_status,
    input  slot_t                           writer_move_resp_err_slot,
    output logic                            cmd_bankmap_move_valid,
    input  logic                            bankmap_cmd_move_ready,
    output bank_idx_t                       cmd_bankmap_move_bank,
    output logic           [           2:0] cmd_bankmap_move_dest,
    output bank_idx_t                       cmd_bankmap_move_rank,
    input  logic                            bankmap_cmd_move_done,
    input  seq_t                            bankmap_cmd_move_stamp,
    output logic                            cmd_plo_renumber_valid,
    output renumber_t                       cmd_plo_renumber,
    input  logic                            plo_cmd_renumber_busy,
    output logic                            cmd_cao_renumber_valid,
    output renumber_t                       cmd_cao_renumber,
    input  logic                            cao_cmd_renumber_busy,
    output logic                            move_cmd_done,
    output engine_result_t                  move_cmd_result,
    output logic                            move_cmd_result_stamped     // the map has switched
);

  localparam int POS_W = ROUTE_POS_W;

  typedef enum logic [3:0] {
    MV_IDLE,
    MV_TABLES,
    MV_BOUNDS,
    MV_RANKS,
    MV_DECIDE,
    MV_CHECK,
    MV_SWITCH,
    MV_SWITCH_WAIT,
    MV_SLIDE_MOVE,
    MV_SLIDE_MOVE_WAIT,
    MV_SLIDE_CLEAR,
    MV_SLIDE_CLEAR_WAIT,
    MV_FINISH
  } move_state_e;

  move_state_e                  state_q;
  move_state_e                  state_next;

  // TABLES AND POOL
  logic                         mover_assigned;
  table_e                       mover_table;
  logic                         dest_is_table;
  table_e                       dest_table;
  route_pos_t                   dest_pool_first;
  route_pos_t                   dest_pool_end;
  logic        [NUM_TABLES-1:0] shrink;
  logic        [NUM_TABLES-1:0] grow;

  logic                         same_table_q;  // a rank change within one table
  logic                         dest_managed_q;
  table_e                       dest_table_q;
  logic        [           1:0] width_log2_q;
  route_pos_t                   pool_first_q;
  route_pos_t                   pool_end_q;
  renumber_t                    plo_renumber_q;
  renumber_t                    cao_renumber_q;

  assign mover_assigned = bankmap_cmd_map[cmd_move_bank].assigned;
  assign mover_table = bankmap_cmd_map[cmd_move_bank].table_id;
  assign dest_is_table = !cmd_move_dest[2];
  assign dest_table = table_e'(cmd_move_dest[1:0]);
  assign dest_pool_first = dest_table[1] ? plo_cmd_pool_first[dest_table[0]]
      : cao_cmd_pool_first[dest_table[0]];
  assign dest_pool_end = dest_table[1] ? plo_cmd_pool_end[dest_table[0]]
      : cao_cmd_pool_end[dest_table[0]];

  // Managed tables that change size. A rank change within one table
  // changes none.
  always_comb begin
    shrink = '0;
    grow   = '0;
    if (mover_assigned) begin
      shrink[mover_table] = 1'b1;
    end
    if (dest_is_table) begin
      grow[dest_table] = 1'b1;
    end
    if ((shrink & grow) != '0) begin
      shrink = '0;
      grow   = '0;
    end
    shrink = shrink & cmd_move_managed;
    grow   = grow & cmd_move_managed;
  end

  // An empty managed table takes min(rank, n) like a raw one, so only a
  // table that holds entries reads its engine's pool.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      same_table_q   <= 1'b0;
      dest_managed_q <= 1'b0;
      dest_table_q   <= TBL_R4;
      width_log2_q   <= '0;
      pool_first_q   <= '0;
      pool_end_q     <= '0;
      plo_renumber_q <= '0;
      cao_renumber_q <= '0;
    end else if (state_q == MV_TABLES) begin
      same_table_q <= mover_assigned && dest_is_table && mover_table == dest_table;
      dest_managed_q <= dest_is_table && cmd_move_managed[dest_table]
          && cmd_move_table_used[dest_table];
      dest_table_q <= dest_table;
      width_log2_q <= table_width_log2(dest_table);
      pool_first_q <= dest_pool_first;
      pool_end_q <= dest_pool_end;
      plo_renumber_q.en <= shrink[TBL_A6:TBL_A4] | grow[TBL_A6:TBL_A4];
      plo_renumber_q.grow <= grow[TBL_A6:TBL_A4];
      cao_renumber_q.en <= shrink[TBL_R6:TBL_R4] | grow[TBL_R6:TBL_R4];
      cao_renumber_q.grow <= grow[TBL_R6:TBL_R4];
    end
  end

  // POOL AFTER THE LEAVE
  // E is a power of two, so every divide below is a shift and a mask.
  route_pos_t bank_entries;  // E
  route_pos_t entry_mask;  // E - 1
  route_pos_t pool_end_left_q;

  assign bank_entries = POS_W'(BANK_ROWS) >> width_log2_q;
  assign entry_mask   = bank_entries - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_end_left_q <= '0;
    end else if (state_q == MV_BOUNDS) begin
      pool_end_left_q <= same_table_q ? pool_end_q - bank_entries : pool_end_q;
    end
  end

  // BOUNDARIES THAT TOUCH THE POOL
  localparam int ENTRY_IDX_W = ROW_IDX_W;

  logic      [ENTRY_IDX_W-1:0] entry_last;  // E - 1 as an entry index
  bank_idx_t                   first_bank;
  bank_idx_t                   end_bank;
  bank_idx_t                   rank_low_q;
  bank_idx_t                   rank_high_q;
  bank_idx_t                   pool_bank_q;  // k, the bank that holds pool_first
  logic      [ENTRY_IDX_W-1:0] slide_up_q;
  logic      [ENTRY_IDX_W-1:0] pool_end_index_q;
  logic      [ENTRY_IDX_W-1:0] slide_down;

  assign entry_last = ENTRY_IDX_W'(entry_mask);
  assign first_bank = BANK_W'(pool_first_q >> (ROW_IDX_W - int'(width_log2_q)));
  assign end_bank   = BANK_W'(pool_end_left_q >> (ROW_IDX_W - int'(width_log2_q)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_low_q       <= '0;
      rank_high_q      <= '0;
      pool_bank_q      <= '0;
      slide_up_q       <= '0;
      pool_end_index_q <= '0;
    end else if (state_q == MV_RANKS) begin
      rank_low_q       <= first_bank + BANK_W'((pool_first_q & entry_mask) != '0);
      rank_high_q      <= end_bank;
      pool_bank_q      <= first_bank;
      slide_up_q       <= ENTRY_IDX_W'(pool_first_q & entry_mask);
      pool_end_index_q <= ENTRY_IDX_W'(pool_end_left_q & entry_mask);
    end
  end

  // (k + 1) E - pe, never E itself because pe lies inside bank k here
  assign slide_down = entry_last - pool_end_index_q + 1'b1;

  // RANK AND SLIDES
  logic                        inside_bank;  // the pool lies inside one bank
  logic                        slide_up;
  logic      [  NUM_BANKS-1:0] pool_bank_hit;
  bank_idx_t                   pool_bank_index;
  bank_idx_t                   rank_clamped;

  logic                        slides_q;
  logic                        slide_up_dir_q;
  bank_idx_t                   rank_q;
  bank_idx_t                   source_bank_q;  // P
  logic      [ENTRY_IDX_W-1:0] slide_count_q;
  logic      [ENTRY_IDX_W-1:0] slide_first_q;

  assign inside_bank = dest_managed_q && rank_low_q > rank_high_q;
  assign slide_up = slide_up_q <= slide_down;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      pool_bank_hit[bank] = bankmap_cmd_map[bank].assigned
          && bankmap_cmd_map[bank].table_id == dest_table_q
          && bankmap_cmd_map[bank].rank == pool_bank_q;
    end
  end

  always_comb begin
    pool_bank_index = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (pool_bank_hit[bank]) begin
        pool_bank_index = bank_idx_t'(bank);
      end
    end
  end

  always_comb begin
    rank_clamped = cmd_move_rank;
    if (cmd_move_rank < rank_low_q) begin
      rank_clamped = rank_low_q;
    end else if (cmd_move_rank > rank_high_q) begin
      rank_clamped = rank_high_q;
    end
  end

  // Up slides go ascending from entry 0, down slides descending from the
  // last entry, so every two distinct entries keep their table order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slides_q       <= 1'b0;
      slide_up_dir_q <= 1'b0;
      rank_q         <= '0;
      source_bank_q  <= '0;
      slide_count_q  <= '0;
      slide_first_q  <= '0;
    end else if (state_q == MV_DECIDE) begin
      slides_q       <= inside_bank;
      slide_up_dir_q <= slide_up;
      source_bank_q  <= pool_bank_index;
      slide_count_q  <= slide_up ? slide_up_q : slide_down;
      slide_first_q  <= slide_up ? '0 : entry_last;
      if (!dest_managed_q) begin
        rank_q <= cmd_move_rank;
      end else if (inside_bank) begin
        rank_q <= slide_up ? pool_bank_q : pool_bank_q + 1'b1;
      end else begin
        rank_q <= rank_clamped;
      end
    end
  end

  // SLIDE WALK
  // One entry index walks the sources, for the checks and then again for
  // the slides.
  logic  [ENTRY_IDX_W-1:0] index_q;
  logic  [ENTRY_IDX_W-1:0] issue_left_q;
  logic  [ENTRY_IDX_W-1:0] answer_left_q;
  logic                    op_accept;
  logic                    resp_error;
  logic                    check_failed_q;
  logic                    slide_failed_q;
  slot_t                   error_slot_q;
  slot_t                   source_slot;
  slot_t                   dest_slot;
  logic                    walk_start;
  logic                    walk_step;
  logic  [ENTRY_IDX_W-1:0] index_first;
  logic  [ENTRY_IDX_W-1:0] index_next;

  assign op_accept = move_writer_op_valid && writer_move_op_ready;
  assign resp_error = writer_move_resp_valid && writer_move_resp_status == SOP_SHADOW_ERR;

  assign source_slot.bank = source_bank_q;
  assign source_slot.row = row_idx_t'(index_q) << width_log2_q;
  assign dest_slot.bank = cmd_move_bank;
  assign dest_slot.row = source_slot.row;

  assign walk_start = (state_q == MV_DECIDE) || (state_q == MV_SWITCH_WAIT && bankmap_cmd_move_done);
  assign walk_step = (state_q == MV_CHECK && op_accept)
      || (state_q == MV_SLIDE_CLEAR_WAIT && writer_move_resp_valid);

  assign index_first = (state_q == MV_DECIDE) ? (slide_up ? '0 : entry_last) : slide_first_q;
  assign index_next = slide_up_dir_q ? index_q + 1'b1 : index_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (walk_start || walk_step) begin
      index_q <= walk_start ? index_first : index_next;
    end
  end

  // Checks are issued back to back and answered in order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_left_q  <= '0;
      answer_left_q <= '0;
    end else if (state_q == MV_DECIDE) begin
      issue_left_q  <= slide_up ? slide_up_q : slide_down;
      answer_left_q <= slide_up ? slide_up_q : slide_down;
    end else if (state_q == MV_SWITCH_WAIT && bankmap_cmd_move_done) begin
      answer_left_q <= slide_count_q;
    end else begin
      if (state_q == MV_CHECK && op_accept) begin
        issue_left_q <= issue_left_q - 1'b1;
      end
      if ((state_q == MV_CHECK || state_q == MV_SLIDE_CLEAR_WAIT) && writer_move_resp_valid) begin
        answer_left_q <= answer_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_failed_q <= 1'b0;
      slide_failed_q <= 1'b0;
      error_slot_q   <= '0;
    end else if (state_q == MV_TABLES) begin
      check_failed_q <= 1'b0;
      slide_failed_q <= 1'b0;
    end else if (resp_error && !check_failed_q) begin
      if (state_q == MV_CHECK) begin
        check_failed_q <= 1'b1;
        error_slot_q   <= writer_move_resp_err_slot;
      end else if (state_q == MV_SLIDE_MOVE_WAIT) begin
        slide_failed_q <= 1'b1;
        error_slot_q   <= writer_move_resp_err_slot;
      end
    end
  end

  // SEQUENCE
  logic checks_done;
  logic renumber_open;

  assign checks_done = answer_left_q == ENTRY_IDX_W'(1) && writer_move_resp_valid;

  always_comb begin
    state_next = state_q;
    case (state_q)
      MV_IDLE: begin
        if (cmd_move_start) begin
          state_next = MV_TABLES;
        end
      end
      MV_TABLES: state_next = MV_BOUNDS;
      MV_BOUNDS: state_next = MV_RANKS;
      MV_RANKS:  state_next = MV_DECIDE;
      MV_DECIDE: state_next = inside_bank ? MV_CHECK : MV_SWITCH;
      MV_CHECK: begin
        if (checks_done) begin
          state_next = (check_failed_q || resp_error) ? MV_FINISH : MV_SWITCH;
        end
      end
      MV_SWITCH: begin
        if (bankmap_cmd_move_ready) begin
          state_next = MV_SWITCH_WAIT;
        end
      end
      MV_SWITCH_WAIT: begin
        if (bankmap_cmd_move_done) begin
          state_next = slides_q ? MV_SLIDE_MOVE : MV_FINISH;
        end
      end
      MV_SLIDE_MOVE: begin
        if (writer_move_op_ready) begin
          state_next = MV_SLIDE_MOVE_WAIT;
        end
      end
      MV_SLIDE_MOVE_WAIT: begin
        if (writer_move_resp_valid) begin
          state_next = resp_error ? MV_FINISH : MV_SLIDE_CLEAR;
        end
      end
      MV_SLIDE_CLEAR: begin
        if (writer_move_op_ready) begin
          state_next = MV_SLIDE_CLEAR_WAIT;
        end
      end
      MV_SLIDE_CLEAR_WAIT: begin
        if (writer_move_resp_valid) begin
          state_next = (answer_left_q == ENTRY_IDX_W'(1)) ? MV_FINISH : MV_SLIDE_MOVE;
        end
      end
      MV_FINISH: begin
        if (!renumber_open) begin
          state_next = MV_IDLE;
        end
      end
      default:   state_next = MV_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MV_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  // WRITER OPERATIONS
  always_comb begin
    move_writer_op = '0;
    move_writer_op.width_log2 = width_log2_q;
    move_writer_op.src = source_slot;
    move_writer_op.dst = source_slot;
    case (state_q)
      MV_SLIDE_MOVE: begin
        move_writer_op.op  = SOP_MOVE;
        move_writer_op.dst = dest_slot;
      end
      MV_SLIDE_CLEAR: begin
        move_writer_op.op = SOP_INVALIDATE;
        move_writer_op.src = '0;
        move_writer_op.retire_moved = 1'b1;
        move_writer_op.moved_to = dest_slot;
      end
      default: move_writer_op.op = SOP_CHECK;
    endcase
  end

  // Every check is issued even after one has failed, so a request once
  // raised is never withdrawn.
  assign move_writer_op_valid = (state_q == MV_CHECK && issue_left_q != '0)
      || state_q == MV_SLIDE_MOVE || state_q == MV_SLIDE_CLEAR;

  // MAP SWITCH
  assign cmd_bankmap_move_valid = state_q == MV_SWITCH;
  assign cmd_bankmap_move_bank = cmd_move_bank;
  assign cmd_bankmap_move_dest = cmd_move_dest;
  assign cmd_bankmap_move_rank = rank_q;

  // RENUMBER
  // The engines see the pulse in the cycle after the switch and stay busy
  // from the next cycle on, so the wait flag can follow busy directly.
  logic renumber_pulse;
  logic renumber_wait_q;

  assign renumber_pulse = cmd_plo_renumber_valid || cmd_cao_renumber_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_plo_renumber_valid <= 1'b0;
      cmd_cao_renumber_valid <= 1'b0;
    end else begin
      cmd_plo_renumber_valid <= state_q == MV_SWITCH_WAIT && bankmap_cmd_move_done
          && plo_renumber_q.en != '0;
      cmd_cao_renumber_valid <= state_q == MV_SWITCH_WAIT && bankmap_cmd_move_done
          && cao_renumber_q.en != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      renumber_wait_q <= 1'b0;
    end else if (renumber_pulse) begin
      renumber_wait_q <= 1'b1;
    end else if (!plo_cmd_renumber_busy && !cao_cmd_renumber_busy) begin
      renumber_wait_q <= 1'b0;
    end
  end

  assign cmd_plo_renumber = plo_renumber_q;
  assign cmd_cao_renumber = cao_renumber_q;
  assign renumber_open = renumber_pulse || renumber_wait_q;

  // RESULT
  logic [MOVE_CNT_W-1:0] slides_done_q;
  logic                  switched_q;
  seq_t                  stamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slides_done_q <= '0;
      switched_q    <= 1'b0;
      stamp_q       <= '0;
    end else if (state_q == MV_TABLES) begin
      slides_done_q <= '0;
      switched_q    <= 1'b0;
    end else begin
      if (state_q == MV_SWITCH_WAIT && bankmap_cmd_move_done) begin
        switched_q <= 1'b1;
        stamp_q    <= bankmap_cmd_move_stamp;
      end
      if (state_q == MV_SLIDE_MOVE_WAIT && writer_move_resp_valid && !resp_error) begin
        slides_done_q <= slides_done_q + 1'b1;
      end
    end
  end

  assign move_cmd_done = state_q == MV_FINISH && !renumber_open;
  assign move_cmd_result_stamped = switched_q;

  always_comb begin
    move_cmd_result            = '0;
    move_cmd_result.status     = ST_OK;
    move_cmd_result.commit_seq = stamp_q;
    move_cmd_result.moves      = slides_done_q;
    if (check_failed_q) begin
      move_cmd_result.status = ST_SHADOW_ERROR;
      move_cmd_result.detail = {16'd0, 8'(error_slot_q.bank), 8'(error_slot_q.row)};
    end else if (slide_failed_q) begin
      move_cmd_result.status = ST_SHADOW_ERROR;
      move_cmd_result.detail = {15'd0, 1'b1, 8'(error_slot_q.bank), 8'(error_slot_q.row)};
    end
  end

endmodule
