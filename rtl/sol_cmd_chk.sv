// Assertions on the command stream, the dispatch handshakes and completions.
module sol_cmd_chk
  import sol_pkg::*;
  import sol_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axis_cmd_tvalid,
    input logic s_axis_cmd_tready,
    input logic [CMD_W-1:0] s_axis_cmd_tdata,
    input logic s_axis_cmd_tlast,
    input logic m_axis_cpl_tvalid,
    input logic m_axis_cpl_tready,
    input logic [CPL_W-1:0] m_axis_cpl_tdata,
    input logic writer_cmd_init_done,
    input logic cmd_writer_op_valid,
    input logic writer_cmd_op_ready,
    input slot_op_t cmd_writer_op,
    input logic writer_cmd_resp_valid,
    input logic writer_cmd_squash,
    input logic cmd_writer_squash_clear,
    input logic move_active,  // the sequencer owns the writer port
    input bank_map_t bankmap_cmd_map,
    input logic cmd_bankmap_move_valid,
    input logic bankmap_cmd_move_ready,
    input bank_idx_t cmd_bankmap_move_bank,
    input logic [2:0] cmd_bankmap_move_dest,
    input bank_idx_t cmd_bankmap_move_rank,
    input logic bankmap_cmd_move_done,
    input logic [NUM_TABLES-1:0] cmd_csr_table_managed,
    input logic [NUM_TABLES-1:0] cmd_csr_table_frozen,
    input logic cmd_csr_busy,
    input logic cmd_plo_req_valid,
    input logic plo_cmd_req_ready,
    input engine_cmd_t cmd_plo_req,
    input logic plo_cmd_done,
    input logic plo_cmd_op_valid,
    input logic cmd_plo_op_ready,
    input slot_op_t plo_cmd_op,
    input logic cmd_plo_resp_valid,
    input logic cmd_plo_renumber_valid,
    input renumber_t cmd_plo_renumber,
    input logic plo_cmd_renumber_busy,
    input logic cmd_cao_req_valid,
    input logic cao_cmd_req_ready,
    input engine_cmd_t cmd_cao_req,
    input logic cao_cmd_done,
    input logic cao_cmd_op_valid,
    input logic cmd_cao_op_ready,
    input slot_op_t cao_cmd_op,
    input logic cmd_cao_resp_valid,
    input logic cmd_cao_renumber_valid,
    input renumber_t cmd_cao_renumber,
    input logic cao_cmd_renumber_busy,
    input logic cao_cmd_idle,
    input logic cpl_in_ready,
    input logic cpl_push,
    input opcode_e cpl_opcode,
    input status_e cpl_status,
    input seq_t cpl_commit_seq,
    input table_e cpl_table,
    input logic cpl_managed  // TABLE_MODE field of the completing command
);

  logic out_of_reset_q;
  logic last_accept;
  logic op_accept;
  logic move_accept;
  logic engine_accept;
  logic engine_op_accept;
  logic cao_accept;
  logic cao_op_accept;
  logic cmd_open_q;
  logic op_open_q;
  logic move_open_q;
  logic engine_open_q;
  logic cao_open_q;
  logic any_engine_open;
  logic [3:0] engine_ops_q;  // engine operations awaiting a response, at most 8
  logic [3:0] cao_ops_q;
  logic move_done_q;
  logic [ROW_IDX_W:0] move_ops_q;  // sequencer operations awaiting a response
  logic move_switched_q;  // the map switched for the current command
  logic move_op_accept;
  logic seq_seen_q;
  seq_t last_commit_seq_q;
  seq_t commit_step;  // wrapping distance from the last commit
  logic [NUM_TABLES-1:0] drop_tables;  // tables named by a drop pulse this cycle
  logic [NUM_TABLES-1:0] dropped_q;  // tables the open command dropped
  logic drop_single;
  logic [NUM_TABLES-1:0] frozen_q;
  logic [NUM_TABLES-1:0] thawed;
  logic push_q;
  logic [NUM_TABLES-1:0] push_dropped_q;

  assign last_accept = s_axis_cmd_tvalid && s_axis_cmd_tready && s_axis_cmd_tlast;
  assign any_engine_open = engine_open_q || cao_open_q;
  assign op_accept = cmd_writer_op_valid && writer_cmd_op_ready && !any_engine_open && !move_active;
  assign move_op_accept = cmd_writer_op_valid && writer_cmd_op_ready && move_active;
  assign move_accept = cmd_bankmap_move_valid && bankmap_cmd_move_ready;
  assign engine_accept = cmd_plo_req_valid && plo_cmd_req_ready;
  assign engine_op_accept = plo_cmd_op_valid && cmd_plo_op_ready;
  assign cao_accept = cmd_cao_req_valid && cao_cmd_req_ready;
  assign cao_op_accept = cao_cmd_op_valid && cmd_cao_op_ready;

  // The assertions are disabled by this flop rather than by rst_n, so that
  // rst_n is never used as data next to its use as an asynchronous reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // OUTSTANDING WORK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_open_q    <= 1'b0;
      op_open_q     <= 1'b0;
      move_open_q   <= 1'b0;
      engine_open_q <= 1'b0;
      cao_open_q    <= 1'b0;
    end else begin
      if (last_accept) begin
        cmd_open_q <= 1'b1;
      end else if (cpl_push) begin
        cmd_open_q <= 1'b0;
      end
      if (op_accept) begin
        op_open_q <= 1'b1;
      end else if (writer_cmd_resp_valid && !any_engine_open && !move_active) begin
        op_open_q <= 1'b0;
      end
      if (move_accept) begin
        move_open_q <= 1'b1;
      end else if (bankmap_cmd_move_done) begin
        move_open_q <= 1'b0;
      end
      if (engine_accept) begin
        engine_open_q <= 1'b1;
      end else if (plo_cmd_done) begin
        engine_open_q <= 1'b0;
      end
      if (cao_accept) begin
        cao_open_q <= 1'b1;
      end else if (cao_cmd_done) begin
        cao_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_ops_q <= '0;
      cao_ops_q    <= '0;
      move_done_q  <= 1'b0;
      move_ops_q   <= '0;
      move_switched_q <= 1'b0;
    end else begin
      move_ops_q   <= move_ops_q + (ROW_IDX_W + 1)'(move_op_accept)
          - (ROW_IDX_W + 1)'(move_active && writer_cmd_resp_valid);
      if (bankmap_cmd_move_done) begin
        move_switched_q <= 1'b1;
      end else if (cpl_push) begin
        move_switched_q <= 1'b0;
      end
      engine_ops_q <= engine_ops_q + 4'(engine_op_accept) - 4'(cmd_plo_resp_valid);
      cao_ops_q    <= cao_ops_q + 4'(cao_op_accept) - 4'(cmd_cao_resp_valid);
      move_done_q  <= bankmap_cmd_move_done;
    end
  end

  // Table order R4, R6, A4, A6 puts the ACL engine's drop bits on top.
  assign drop_tables = {
    cmd_plo_renumber_valid ? cmd_plo_renumber.drop : 2'b00,
    cmd_cao_renumber_valid ? cmd_cao_renumber.drop : 2'b00
  };

  assign drop_single = (drop_tables & (drop_tables - 1'b1)) == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q <= '0;
    end else if (cpl_push) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= dropped_q | drop_tables;
    end
  end

  // Freeze bits that fell at the last edge, and what that edge pushed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_q       <= '0;
      push_q         <= 1'b0;
      push_dropped_q <= '0;
    end else begin
      frozen_q       <= cmd_csr_table_frozen;
      push_q         <= cpl_push;
      push_dropped_q <= dropped_q;
    end
  end

  assign thawed = frozen_q & ~cmd_csr_table_frozen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_seen_q        <= 1'b0;
      last_commit_seq_q <= '0;
    end else if (cpl_push) begin
      seq_seen_q        <= 1'b1;
      last_commit_seq_q <= cpl_commit_seq;
    end
  end

  // Set at the first clock edge; a checker variable, so a start value is fine
  bit ticked_q;
  initial ticked_q = 1'b0;
  always @(posedge clk) ticked_q <= 1'b1;

  default clocking @(posedge clk);
  endclocking

  // A design that starts from random values has not applied its reset
  // before the first clock edge
  default disable iff (!out_of_reset_q || !ticked_q);

  // COMMAND STREAM
  a_ready_after_init :
  assert property (disable iff (1'b0) ticked_q && !writer_cmd_init_done |-> !s_axis_cmd_tready);

  a_cmd_valid_known :
  assert property (!$isunknown({s_axis_cmd_tvalid, s_axis_cmd_tready}));

  a_cmd_beat_stable :
  assert property (s_axis_cmd_tvalid && !s_axis_cmd_tready |=> s_axis_cmd_tvalid && $stable(
      {s_axis_cmd_tdata, s_axis_cmd_tlast}
  ));

  a_last_when_idle :
  assert property (last_accept |-> !cmd_open_q && cpl_in_ready);

  a_last_after_bookkeeping :
  assert property (s_axis_cmd_tready |-> $past(cao_cmd_idle));

  a_busy :
  assert property (cmd_csr_busy == cmd_open_q);

  // SLOT OPERATIONS
  a_op_stable :
  assert property (cmd_writer_op_valid && !writer_cmd_op_ready |=> cmd_writer_op_valid && $stable(
      cmd_writer_op
  ));

  a_op_single :
  assert property (cmd_writer_op_valid && !any_engine_open && !move_active |->
      !op_open_q && cmd_open_q);

  a_resp_expected :
  assert property (writer_cmd_resp_valid |-> op_open_q || engine_ops_q != '0 || cao_ops_q != '0
      || move_ops_q != '0);

  a_op_aligned :
  assert property (cmd_writer_op_valid && !any_engine_open |->
      (cmd_writer_op.dst.row & ((row_idx_t'(1) << cmd_writer_op.width_log2) - 1'b1)) == '0);

  // ENGINE
  a_req_stable :
  assert property (cmd_plo_req_valid && !plo_cmd_req_ready |=> cmd_plo_req_valid && $stable(
      cmd_plo_req
  ));

  a_req_single :
  assert property (cmd_plo_req_valid |-> !any_engine_open && !op_open_q && cmd_open_q);

  a_req_managed :
  assert property (cmd_plo_req_valid |-> cmd_csr_table_managed[cmd_plo_req.table_id]);

  a_engine_done_expected :
  assert property (plo_cmd_done |-> engine_open_q);

  a_engine_done_drained :
  assert property (plo_cmd_done |-> engine_ops_q == '0 && !plo_cmd_op_valid);

  a_engine_op_in_command :
  assert property (plo_cmd_op_valid |-> engine_open_q);

  a_engine_op_stable :
  assert property (plo_cmd_op_valid && !cmd_plo_op_ready |=> plo_cmd_op_valid && $stable(
      plo_cmd_op
  ));

  a_engine_resp_expected :
  assert property (cmd_plo_resp_valid |-> engine_ops_q != '0);

  a_engine_ops_bound :
  assert property (engine_op_accept |-> engine_ops_q < 4'd8);

  a_engine_owns_writer :
  assert property (engine_open_q |-> cmd_writer_op_valid == plo_cmd_op_valid
      && cmd_plo_resp_valid == writer_cmd_resp_valid);

  a_engine_idle_port :
  assert property (!engine_open_q |-> !cmd_plo_op_ready && !cmd_plo_resp_valid);

  a_renumber_after_move :
  assert property (cmd_plo_renumber_valid && cmd_plo_renumber.drop == '0 |-> move_done_q
      && cmd_plo_renumber.en != '0 && (cmd_plo_renumber.grow & ~cmd_plo_renumber.en) == '0);

  a_renumber_idle :
  assert property (cmd_plo_renumber_valid |-> !engine_open_q && !cmd_plo_req_valid
      && !plo_cmd_renumber_busy);

  a_renumber_managed :
  assert property (cmd_plo_renumber_valid |->
      (cmd_plo_renumber.en & ~{cmd_csr_table_managed[TBL_A6], cmd_csr_table_managed[TBL_A4]}) == '0);

  a_req_not_frozen :
  assert property (cmd_plo_req_valid |-> !cmd_csr_table_frozen[cmd_plo_req.table_id]);

  // ROUTE ENGINE
  a_cao_req_stable :
  assert property (cmd_cao_req_valid && !cao_cmd_req_ready |=> cmd_cao_req_valid && $stable(
      cmd_cao_req
  ));

  a_cao_req_single :
  assert property (cmd_cao_req_valid |-> !any_engine_open && !op_open_q && cmd_open_q);

  a_cao_req_managed :
  assert property (cmd_cao_req_valid |-> cmd_csr_table_managed[cmd_cao_req.table_id]
      && !cmd_cao_req.table_id[1]);

  a_cao_req_after_bookkeeping :
  assert property (cmd_cao_req_valid |-> cao_cmd_idle);

  a_one_engine :
  assert property (!(cmd_plo_req_valid && cmd_cao_req_valid) && !(engine_open_q && cao_open_q));

  a_cao_done_expected :
  assert property (cao_cmd_done |-> cao_open_q);

  a_cao_done_drained :
  assert property (cao_cmd_done |-> cao_ops_q == '0 && !cao_cmd_op_valid);

  a_cao_op_in_command :
  assert property (cao_cmd_op_valid |-> cao_open_q);

  a_cao_op_stable :
  assert property (cao_cmd_op_valid && !cmd_cao_op_ready |=> cao_cmd_op_valid && $stable(
      cao_cmd_op
  ));

  a_cao_resp_expected :
  assert property (cmd_cao_resp_valid |-> cao_ops_q != '0);

  a_cao_ops_bound :
  assert property (cao_op_accept |-> cao_ops_q < 4'd8);

  a_cao_owns_writer :
  assert property (cao_open_q |-> cmd_writer_op_valid == cao_cmd_op_valid
      && cmd_cao_resp_valid == writer_cmd_resp_valid && !cmd_plo_op_ready && !cmd_plo_resp_valid);

  a_plo_owns_writer :
  assert property (engine_open_q |-> !cmd_cao_op_ready && !cmd_cao_resp_valid);

  a_cao_idle_port :
  assert property (!cao_open_q |-> !cmd_cao_op_ready && !cmd_cao_resp_valid);

  a_cao_renumber_after_move :
  assert property (cmd_cao_renumber_valid && cmd_cao_renumber.drop == '0 |-> move_done_q
      && cmd_cao_renumber.en != '0 && (cmd_cao_renumber.grow & ~cmd_cao_renumber.en) == '0);

  a_cao_renumber_idle :
  assert property (cmd_cao_renumber_valid |-> cao_cmd_idle && !cao_open_q && !cmd_cao_req_valid
      && !cao_cmd_renumber_busy);

  a_cao_renumber_managed :
  assert property (cmd_cao_renumber_valid |->
      (cmd_cao_renumber.en & ~{cmd_csr_table_managed[TBL_R6], cmd_csr_table_managed[TBL_R4]}) == '0);

  a_cao_req_not_frozen :
  assert property (cmd_cao_req_valid |-> !cmd_csr_table_frozen[cmd_cao_req.table_id]);

  // BANK MOVES
  a_move_stable :
  assert property (cmd_bankmap_move_valid && !bankmap_cmd_move_ready |=>
      cmd_bankmap_move_valid && $stable(
      {cmd_bankmap_move_bank, cmd_bankmap_move_dest, cmd_bankmap_move_rank}
  ));

  a_move_single :
  assert property (cmd_bankmap_move_valid |-> !move_open_q && cmd_open_q);

  a_done_expected :
  assert property (bankmap_cmd_move_done |-> move_open_q);

  a_move_not_frozen :
  assert property (cmd_bankmap_move_valid |->
      !(!cmd_bankmap_move_dest[2] && cmd_csr_table_frozen[cmd_bankmap_move_dest[1:0]])
      && !(bankmap_cmd_map[cmd_bankmap_move_bank].assigned
      && cmd_csr_table_frozen[bankmap_cmd_map[cmd_bankmap_move_bank].table_id]));

  // BANK MOVE SEQUENCER
  // Sources are checked before the switch. Slides come after it and copy
  // into the same row of the moving bank, then retire the source there.
  a_move_op_kind :
  assert property (cmd_writer_op_valid && move_active |->
      cmd_writer_op.op inside {SOP_CHECK, SOP_MOVE, SOP_INVALIDATE});

  a_check_before_switch :
  assert property (cmd_writer_op_valid && move_active && cmd_writer_op.op == SOP_CHECK |->
      !move_switched_q && !move_open_q && cmd_writer_op.src == cmd_writer_op.dst);

  a_slide_after_switch :
  assert property (cmd_writer_op_valid && move_active && cmd_writer_op.op != SOP_CHECK |->
      move_switched_q && !move_open_q && move_ops_q == '0);

  a_slide_into_mover :
  assert property (cmd_writer_op_valid && move_active && cmd_writer_op.op == SOP_MOVE |->
      cmd_writer_op.dst.bank == cmd_bankmap_move_bank
      && cmd_writer_op.src.bank != cmd_bankmap_move_bank
      && cmd_writer_op.dst.row == cmd_writer_op.src.row && !cmd_writer_op.retire_moved);

  a_slide_retire :
  assert property (cmd_writer_op_valid && move_active && cmd_writer_op.op == SOP_INVALIDATE |->
      cmd_writer_op.retire_moved && cmd_writer_op.moved_to.bank == cmd_bankmap_move_bank
      && cmd_writer_op.moved_to.row == cmd_writer_op.dst.row);

  a_slide_source_owned :
  assert property (cmd_writer_op_valid && move_active && cmd_writer_op.op != SOP_INVALIDATE |->
      bankmap_cmd_map[cmd_writer_op.src.bank].assigned
      && (!move_switched_q || (bankmap_cmd_map[cmd_writer_op.src.bank].table_id
      == bankmap_cmd_map[cmd_bankmap_move_bank].table_id)));

  a_move_ops_bound :
  assert property (move_ops_q <= (ROW_IDX_W + 1)'(BANK_ROWS / 2));

  // MOVE-SOURCE UPSET
  a_squash_clear_drained :
  assert property (cmd_writer_squash_clear |-> writer_cmd_squash && !cmd_writer_op_valid
      && !op_open_q && engine_ops_q == '0 && cao_ops_q == '0 && move_ops_q == '0);

  a_squash_clear_at_end :
  assert property (cmd_writer_squash_clear |-> cpl_push && cpl_status == ST_SHADOW_ERROR);

  a_squash_ends :
  assert property (cpl_push && writer_cmd_squash |-> cmd_writer_squash_clear);

  // TABLE MODE RAW OF A FROZEN TABLE
  // A drop names one frozen table of its engine, outside every bank move,
  // and at most once a command. The freeze ends only with the completion of
  // the TABLE_MODE that sent it.
  a_drop_alone :
  assert property (drop_tables != '0 |-> drop_single && !move_open_q && !move_done_q
      && !move_switched_q && dropped_q == '0 && cmd_open_q);

  a_drop_word :
  assert property (cmd_plo_renumber_valid && cmd_plo_renumber.drop != '0 |->
      cmd_plo_renumber.en == '0 && cmd_plo_renumber.grow == '0);

  a_cao_drop_word :
  assert property (cmd_cao_renumber_valid && cmd_cao_renumber.drop != '0 |->
      cmd_cao_renumber.en == '0 && cmd_cao_renumber.grow == '0);

  a_drop_frozen :
  assert property (drop_tables != '0 |-> (drop_tables & ~cmd_csr_table_frozen) == '0
      && (drop_tables & ~cmd_csr_table_managed) == '0);

  a_drop_completion :
  assert property (cpl_push && dropped_q != '0 |-> cpl_opcode == OP_TABLE_MODE
      && cpl_status == ST_OK && !cpl_managed && dropped_q == NUM_TABLES'(1 << cpl_table));

  a_raw_mode_drops :
  assert property (cpl_push && cpl_opcode == OP_TABLE_MODE && cpl_status == ST_OK && !cpl_managed
      && cmd_csr_table_frozen[cpl_table] |-> dropped_q[cpl_table]);

  a_push_after_drop :
  assert property (cpl_push |-> drop_tables == '0);

  a_frozen_clears :
  assert property (thawed != '0 |-> push_q && thawed == push_dropped_q);

  // COMPLETIONS
  a_push_room :
  assert property (cpl_push |-> cpl_in_ready && cmd_open_q);

  a_push_idle :
  assert property (cpl_push |-> !op_open_q && !move_open_q && !any_engine_open
      && move_ops_q == '0 && !plo_cmd_renumber_busy && !cao_cmd_renumber_busy);

  // Sequence numbers wrap at 2^32, so the order is the sign of the wrapping
  // difference. This assumes two completions in a row commit less than 2^31
  // lookups apart, about 5 s of traffic at one lookup per cycle.
  assign commit_step = cpl_commit_seq - last_commit_seq_q;

  a_commit_order :
  assert property (cpl_push && seq_seen_q |-> !commit_step[SEQ_W-1]);

  a_cpl_valid_known :
  assert property (!$isunknown(m_axis_cpl_tvalid));

  a_cpl_stable :
  assert property (m_axis_cpl_tvalid && !m_axis_cpl_tready |=> m_axis_cpl_tvalid && $stable(
      m_axis_cpl_tdata
  ));

  a_cpl_known :
  assert property (m_axis_cpl_tvalid |-> !$isunknown(m_axis_cpl_tdata));

endmodule

bind sol_cmd sol_cmd_chk u_cmd_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .s_axis_cmd_tvalid      (s_axis_cmd_tvalid),
    .s_axis_cmd_tready      (s_axis_cmd_tready),
    .s_axis_cmd_tdata       (s_axis_cmd_tdata),
    .s_axis_cmd_tlast       (s_axis_cmd_tlast),
    .m_axis_cpl_tvalid      (m_axis_cpl_tvalid),
    .m_axis_cpl_tready      (m_axis_cpl_tready),
    .m_axis_cpl_tdata       (m_axis_cpl_tdata),
    .writer_cmd_init_done   (writer_cmd_init_done),
    .cmd_writer_op_valid    (cmd_writer_op_valid),
    .writer_cmd_op_ready    (writer_cmd_op_ready),
    .cmd_writer_op          (cmd_writer_op),
    .writer_cmd_resp_valid  (writer_cmd_resp_valid),
    .writer_cmd_squash      (writer_cmd_squash),
    .cmd_writer_squash_clear(cmd_writer_squash_clear),
    .move_active            (move_active),
    .bankmap_cmd_map        (bankmap_cmd_map),
    .cmd_bankmap_move_valid (cmd_bankmap_move_valid),
    .bankmap_cmd_move_ready (bankmap_cmd_move_ready),
    .cmd_bankmap_move_bank  (cmd_bankmap_move_bank),
    .cmd_bankmap_move_dest  (cmd_bankmap_move_dest),
    .cmd_bankmap_move_rank  (cmd_bankmap_move_rank),
    .bankmap_cmd_move_done  (bankmap_cmd_move_done),
    .cmd_csr_table_managed  (cmd_csr_table_managed),
    .cmd_csr_table_frozen   (cmd_csr_table_frozen),
    .cmd_csr_busy           (cmd_csr_busy),
    .cmd_plo_req_valid      (cmd_plo_req_valid),
    .plo_cmd_req_ready      (plo_cmd_req_ready),
    .cmd_plo_req            (cmd_plo_req),
    .plo_cmd_done           (plo_cmd_done),
    .plo_cmd_op_valid       (plo_cmd_op_valid),
    .cmd_plo_op_ready       (cmd_plo_op_ready),
    .plo_cmd_op             (plo_cmd_op),
    .cmd_plo_resp_valid     (cmd_plo_resp_valid),
    .cmd_plo_renumber_valid (cmd_plo_renumber_valid),
    .cmd_plo_renumber       (cmd_plo_renumber),
    .plo_cmd_renumber_busy  (plo_cmd_renumber_busy),
    .cmd_cao_req_valid      (cmd_cao_req_valid),
    .cao_cmd_req_ready      (cao_cmd_req_ready),
    .cmd_cao_req            (cmd_cao_req),
    .cao_cmd_done           (cao_cmd_done),
    .cao_cmd_op_valid       (cao_cmd_op_valid),
    .cmd_cao_op_ready       (cmd_cao_op_ready),
    .cao_cmd_op             (cao_cmd_op),
    .cmd_cao_resp_valid     (cmd_cao_resp_valid),
    .cmd_cao_renumber_valid (cmd_cao_renumber_valid),
    .cmd_cao_renumber       (cmd_cao_renumber),
    .cao_cmd_renumber_busy  (cao_cmd_renumber_busy),
    .cao_cmd_idle           (cao_cmd_idle),
    .cpl_in_ready           (cpl_in_ready),
    .cpl_push               (cpl_push),
    .cpl_opcode             (cpl_entry.opcode),
    .cpl_status             (cpl_entry.status),
    .cpl_commit_seq         (cpl_entry.commit_seq),
    .cpl_table              (decoded.fields.table_id),
    .cpl_managed            (decoded.fields.managed)
);
