// Bound assertions of the slot writer.
module sol_slot_writer_chk
  import sol_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // Whole port structs are bound, and only some fields are checked.
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     cmd_writer_op_valid,
    input logic                                     writer_cmd_op_ready,
    input slot_op_t                                 cmd_writer_op,
    input logic                                     writer_cmd_resp_valid,
    input slot_resp_t                               writer_cmd_resp,
    input logic                                     writer_cmd_squash,
    input logic                                     cmd_writer_squash_clear,
    input logic                                     adram_writer_refresh_valid,
    input logic                                     writer_adram_refresh_ready,
    input slot_t                                    adram_writer_refresh_slot,
    input logic                                     scrub_writer_refresh_valid,
    input logic                                     writer_scrub_refresh_ready,
    input slot_t                                    scrub_writer_refresh_slot,
    input logic                                     scrub_writer_fix_valid,
    input logic                                     writer_scrub_fix_ready,
    input slot_t                                    scrub_writer_fix_slot,
    input seq_t                                     writer_cmd_search_seq,
    input bank_write_t                              writer_bank_write,
    input ad_write_t                                writer_adram_write,
    input hit_op_t                                  writer_csr_hit_op,
    input logic        [NUM_BANKS-1:0][ROW_IDX_W:0] writer_valid_count,
    input logic                                     writer_init_done,
    input logic                                     writer_csr_shadow_err,
    input logic                                     writer_csr_shadow_fixed,
    input logic        [          2:0]              writer_csr_inject_used,
    input logic                                     init_active,
    input logic                                     commit,
    input logic                                     commit_engine,
    input logic                                     commit_skip,
    input logic                                     commit_move_written,
    input logic                                     commit_move_failed,
    input logic                                     effect_ad,
    input hit_op_e                                  effect_hit,
    input logic                                     shadow_read_en,
    input slot_t                                    shadow_read_slot,
    input logic        [          1:0]              shadow_read_width_log2,
    input logic                                     shadow_write_en,
    input slot_t                                    shadow_write_slot,
    input logic        [          1:0]              shadow_write_width_log2,
    input logic                                     search_valid,
    input logic                                     check_commit,
    input logic                                     shadow_corrected,
    input logic                                     shadow_failed
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int INIT_LIMIT = 4096;
  localparam int PACE_OPS = 8;
  localparam int PACE_WINDOW = 8;
  localparam int PIPE_OPS = 5;  // capture to answer
  localparam int READ_TO_COMMIT = 3;
  localparam int LANE_W = $clog2(MAX_GROUP);

  logic engine_accept;
  logic effect_q;  // the cycle after a commit, that of its bank write
  logic repair_accept;
  logic repair_waiting;
  logic paced;
  logic [3:0] engine_age_q;  // cycles since the last engine operation, saturating
  logic [3:0] engine_since_repair_q;
  logic [3:0] repair_wait_ops_q;
  logic [MAX_GROUP-1:0] write_lanes;
  logic [BANK_W+ROW_IDX_W-LANE_W-1:0] write_quad;
  logic [READ_TO_COMMIT-1:1] recent_read_q;
  logic [READ_TO_COMMIT-1:1][BANK_W+ROW_IDX_W-LANE_W-1:0] recent_quad_q;
  logic [READ_TO_COMMIT-1:1][MAX_GROUP-1:0] recent_lanes_q;
  logic [2:0] ops_open_q;
  logic stamp_seen_q;
  seq_t last_stamp_q;
  int unsigned init_cycles_q;
  int group_rows;

  function automatic logic [BANK_W+ROW_IDX_W-LANE_W-1:0] quad_of(slot_t slot);
    return {slot.bank, slot.row[ROW_IDX_W-1:LANE_W]};
  endfunction

  function automatic logic [MAX_GROUP-1:0] lanes_of(logic [LANE_W-1:0] lane,
                                                    logic [1:0] width_log2);
    logic [MAX_GROUP-1:0] rows;
    case (width_log2)
      2'd0:    rows = 4'b0001;
      2'd1:    rows = 4'b0011;
      default: rows = 4'b1111;
    endcase
    return rows << lane;
  endfunction

  assign engine_accept = cmd_writer_op_valid && writer_cmd_op_ready;
  assign repair_accept = writer_adram_refresh_ready || writer_scrub_refresh_ready ||
      writer_scrub_fix_ready;
  assign repair_waiting = (adram_writer_refresh_valid || scrub_writer_refresh_valid ||
      scrub_writer_fix_valid) && !repair_accept;
  assign paced = engine_age_q < 4'(PACE_WINDOW);
  assign write_quad = quad_of(shadow_write_slot);
  assign write_lanes = lanes_of(shadow_write_slot.row[LANE_W-1:0], shadow_write_width_log2);

  // Shadow reads of the last cycles, index 1 the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_read_q <= '0;
    end else begin
      recent_read_q[1] <= shadow_read_en;
      for (int ago = 2; ago < READ_TO_COMMIT; ago++) begin
        recent_read_q[ago] <= recent_read_q[ago-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    recent_quad_q[1]  <= quad_of(shadow_read_slot);
    recent_lanes_q[1] <= lanes_of(shadow_read_slot.row[LANE_W-1:0], shadow_read_width_log2);
    for (int ago = 2; ago < READ_TO_COMMIT; ago++) begin
      recent_quad_q[ago]  <= recent_quad_q[ago-1];
      recent_lanes_q[ago] <= recent_lanes_q[ago-1];
    end
  end
  assign group_rows = 1 << writer_bank_write.width_log2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_age_q <= 4'(PACE_WINDOW);
      engine_since_repair_q <= 4'(PACE_OPS);
      repair_wait_ops_q <= '0;
    end else begin
      if (engine_accept) begin
        engine_age_q <= '0;
      end else if (!paced) begin
        engine_age_q <= 4'(PACE_WINDOW);
      end else begin
        engine_age_q <= engine_age_q + 1'b1;
      end
      if (repair_accept) begin
        engine_since_repair_q <= '0;
      end else if (engine_accept && engine_since_repair_q != '1) begin
        engine_since_repair_q <= engine_since_repair_q + 1'b1;
      end
      if (!repair_waiting) begin
        repair_wait_ops_q <= '0;
      end else if (engine_accept && repair_wait_ops_q != '1) begin
        repair_wait_ops_q <= repair_wait_ops_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops_open_q <= '0;
      effect_q <= 1'b0;
      stamp_seen_q <= 1'b0;
      last_stamp_q <= '0;
      init_cycles_q <= 0;
    end else begin
      ops_open_q <= ops_open_q + 3'(engine_accept) - 3'(writer_cmd_resp_valid);
      effect_q   <= commit;
      if (writer_cmd_resp_valid) begin
        stamp_seen_q <= 1'b1;
        last_stamp_q <= writer_cmd_resp.stamp;
      end
      if (!writer_init_done) begin
        init_cycles_q <= init_cycles_q + 1;
      end
    end
  end

  // HANDSHAKES
  op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_writer_op_valid && !writer_cmd_op_ready |=>
      cmd_writer_op_valid && $stable(
      cmd_writer_op
  ))
  else $error("engine operation changed while waiting");

  adram_refresh_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      adram_writer_refresh_valid && !writer_adram_refresh_ready |=>
      adram_writer_refresh_valid && $stable(
      adram_writer_refresh_slot
  ))
  else $error("refresh request changed while waiting");

  scrub_refresh_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_writer_refresh_valid && !writer_scrub_refresh_ready |=>
      scrub_writer_refresh_valid && $stable(
      scrub_writer_refresh_slot
  ))
  else $error("scrub refresh request changed while waiting");

  scrub_fix_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_writer_fix_valid && !writer_scrub_fix_ready |=>
      scrub_writer_fix_valid && $stable(
      scrub_writer_fix_slot
  ))
  else $error("shadow fix request changed while waiting");

  op_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_accept |-> cmd_writer_op.op <= SOP_SHADOW_FIX)
  else $error("unknown slot operation %0d", cmd_writer_op.op);

  op_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      engine_accept && cmd_writer_op.op != SOP_HIT_QUERY |->
      cmd_writer_op.width_log2 <= 2'd2 &&
      (int'(cmd_writer_op.dst.row) % (1 << cmd_writer_op.width_log2)) == 0 &&
      (int'(cmd_writer_op.src.row) % (1 << cmd_writer_op.width_log2)) == 0)
  else $error("slot operation on an unaligned group");

  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        writer_cmd_op_ready,
        writer_adram_refresh_ready,
        writer_scrub_refresh_ready,
        writer_scrub_fix_ready
      }
  ))
  else $error("two requests granted in one cycle");

  ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (writer_cmd_op_ready -> cmd_writer_op_valid) &&
      (writer_adram_refresh_ready -> adram_writer_refresh_valid) &&
      (writer_scrub_refresh_ready -> scrub_writer_refresh_valid) &&
      (writer_scrub_fix_ready -> scrub_writer_fix_valid))
  else $error("grant without a request");

  // REPAIR PACING
  paced_repair_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      repair_accept && paced |-> engine_since_repair_q >= 4'(PACE_OPS))
  else $error("paced repair after %0d engine operations", $sampled(engine_since_repair_q));

  repair_served_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) repair_wait_ops_q <= 4'(PACE_OPS))
  else $error("repair passed over by %0d engine operations", $sampled(repair_wait_ops_q));

  // INITIALIZATION
  no_grant_before_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !writer_init_done |-> !(writer_cmd_op_ready || writer_adram_refresh_ready ||
                              writer_scrub_refresh_ready || writer_scrub_fix_ready))
  else $error("request served before the initialization ended");

  init_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !writer_init_done |-> init_cycles_q < INIT_LIMIT)
  else $error("initialization longer than %0d cycles", INIT_LIMIT);

  init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) writer_init_done |=> writer_init_done)
  else $error("init done fell without a reset");

  // RESPONSES
  response_has_op :
  assert property (@(posedge clk) disable iff (!rst_n) writer_cmd_resp_valid |-> ops_open_q != '0)
  else $error("response without an open operation");

  ops_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ops_open_q <= 3'(PIPE_OPS))
  else $error("more than %0d engine operations open", PIPE_OPS);

  stamp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_cmd_resp_valid && stamp_seen_q |->
      !(writer_cmd_resp.stamp - last_stamp_q >= seq_t'(1) << (SEQ_W - 1)))
  else $error("stamp %0d below the previous %0d", writer_cmd_resp.stamp, last_stamp_q);

  // The stamp can count a search of the answer's own cycle.
  stamp_not_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_cmd_resp_valid |->
      !(writer_cmd_search_seq + seq_t'(search_valid) - writer_cmd_resp.stamp >=
        seq_t'(1) << (SEQ_W - 1)))
  else $error("stamp %0d ahead of the search count", writer_cmd_resp.stamp);

  // BANK WRITES
  bank_write_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_bank_write.en |->
      writer_bank_write.width_log2 <= 2'd2 && (int'(writer_bank_write.slot.row) % group_rows) == 0)
  else $error("bank write to an unaligned group");

  bank_write_cause :
  assert property (@(posedge clk) disable iff (!rst_n) writer_bank_write.en |-> $past(
      init_active
  ) || effect_q)
  else $error("bank write outside an operation");

  shadow_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(shadow_read_en && shadow_write_en))
  else $error("shadow read and write in one cycle");

  // A read commits READ_TO_COMMIT cycles later, so a read of the same words
  // in the cycles just before a write came from a younger operation, which
  // then misses the write.
  for (genvar ago = 1; ago < READ_TO_COMMIT; ago++) begin : g_stale
    stale_shadow_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_write_en && recent_read_q[ago] |->
        recent_quad_q[ago] != write_quad || (recent_lanes_q[ago] & write_lanes) == '0)
    else $error("shadow read %0d cycles before a write to the same words", ago);
  end

  // CHECK
  check_write_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_commit |-> shadow_write_en == (shadow_corrected && !shadow_failed))
  else $error("check shadow write-back does not follow its decode");

  check_shadow_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_commit |=> !writer_bank_write.en && !effect_ad && effect_hit == HIT_NONE)
  else $error("check wrote more than the shadow store");

  // SQUASH
  squash_set :
  assert property (@(posedge clk) disable iff (!rst_n) commit_move_failed |=> writer_cmd_squash)
  else $error("failed MOVE did not set the squash");

  squash_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      !writer_cmd_squash ##1 writer_cmd_squash |-> $past(
      commit_move_failed
  ))
  else $error("squash set without a failed MOVE");

  squash_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_cmd_squash && !cmd_writer_squash_clear |=> writer_cmd_squash)
  else $error("squash dropped without a clear");

  squash_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_writer_squash_clear && !commit_move_failed |=> !writer_cmd_squash)
  else $error("squash still set after its clear");

  skip_of_squash :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit |-> commit_skip == (commit_engine && writer_cmd_squash))
  else $error("skip %0d with squash %0d", $sampled(commit_skip), $sampled(writer_cmd_squash));

  skip_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && commit_skip |-> !shadow_write_en && writer_csr_inject_used == '0 ##1
      !writer_bank_write.en && !effect_ad && effect_hit == HIT_NONE &&
      !writer_csr_shadow_err && !writer_csr_shadow_fixed ##1 $stable(
      writer_valid_count
  ))
  else $error("skipped operation wrote");

  skip_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && commit_skip |=> writer_cmd_resp_valid &&
      writer_cmd_resp.status == SOP_SKIPPED && !writer_cmd_resp.moved)
  else $error("skipped operation not answered SKIPPED");

  skipped_in_squash :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_cmd_resp_valid && writer_cmd_resp.status == SOP_SKIPPED |-> $past(
      writer_cmd_squash
  ))
  else $error("SKIPPED answer outside a squash");

  moved_of_move :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_cmd_resp_valid |-> writer_cmd_resp.moved == $past(
      commit_move_written
  ))
  else $error("moved bit %0d does not match the MOVE", writer_cmd_resp.moved);

  // DELAYED WRITES
  ad_after_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_bank_write.en && effect_q && effect_ad |-> ##AD_WRITE_DELAY
      writer_adram_write.en &&
      writer_adram_write.slot == $past(
      writer_bank_write.slot, AD_WRITE_DELAY
  ))
  else $error("associated-data write not %0d cycles after its bank write", AD_WRITE_DELAY);

  ad_has_effect :
  assert property (@(posedge clk) disable iff (!rst_n) writer_adram_write.en |-> $past(
      effect_q, AD_WRITE_DELAY
  ))
  else $error("associated-data write without an operation %0d cycles before", AD_WRITE_DELAY);

  hit_after_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_bank_write.en && effect_q && effect_hit != HIT_NONE |-> ##AD_WRITE_DELAY
      writer_csr_hit_op.op != HIT_NONE &&
      (writer_csr_hit_op.op == HIT_MERGE ?
           writer_csr_hit_op.src == $past(
      writer_bank_write.slot, AD_WRITE_DELAY
  ) : writer_csr_hit_op.dst == $past(
      writer_bank_write.slot, AD_WRITE_DELAY
  )))
  else $error("hit operation not %0d cycles after its bank write", AD_WRITE_DELAY);

  hit_has_effect :
  assert property (@(posedge clk) disable iff (!rst_n) writer_csr_hit_op.op != HIT_NONE |-> $past(
      effect_q, AD_WRITE_DELAY
  ))
  else $error("hit operation without an operation %0d cycles before", AD_WRITE_DELAY);

  // VALID COUNTS
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_count
    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(writer_valid_count[bank]) <= BANK_ROWS)
    else $error("valid count of bank %0d over %0d", bank, BANK_ROWS);
  end

endmodule

bind sol_slot_writer sol_slot_writer_chk u_sol_slot_writer_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .cmd_writer_op_valid       (cmd_writer_op_valid),
    .writer_cmd_op_ready       (writer_cmd_op_ready),
    .cmd_writer_op             (cmd_writer_op),
    .writer_cmd_resp_valid     (writer_cmd_resp_valid),
    .writer_cmd_resp           (writer_cmd_resp),
    .writer_cmd_squash         (writer_cmd_squash),
    .cmd_writer_squash_clear   (cmd_writer_squash_clear),
    .adram_writer_refresh_valid(adram_writer_refresh_valid),
    .writer_adram_refresh_ready(writer_adram_refresh_ready),
    .adram_writer_refresh_slot (adram_writer_refresh_slot),
    .scrub_writer_refresh_valid(scrub_writer_refresh_valid),
    .writer_scrub_refresh_ready(writer_scrub_refresh_ready),
    .scrub_writer_refresh_slot (scrub_writer_refresh_slot),
    .scrub_writer_fix_valid    (scrub_writer_fix_valid),
    .writer_scrub_fix_ready    (writer_scrub_fix_ready),
    .scrub_writer_fix_slot     (scrub_writer_fix_slot),
    .writer_cmd_search_seq     (writer_cmd_search_seq),
    .writer_bank_write         (writer_bank_write),
    .writer_adram_write        (writer_adram_write),
    .writer_csr_hit_op         (writer_csr_hit_op),
    .writer_valid_count        (writer_valid_count),
    .writer_init_done          (writer_init_done),
    .writer_csr_shadow_err     (writer_csr_shadow_err),
    .writer_csr_shadow_fixed   (writer_csr_shadow_fixed),
    .writer_csr_inject_used    (writer_csr_inject_used),
    .init_active               (init_active_q),
    .commit                    (commit),
    .commit_engine             (commit_q.engine),
    .commit_skip               (commit_skip_q),
    .commit_move_written       (commit_live && commit_q.engine && op_is_move && !read_failed),
    .commit_move_failed        (squash_set),
    .effect_ad                 (ad_pipe_q[0].en),
    .effect_hit                (hit_pipe_q[0].op),
    .shadow_read_en            (shadow_read_en),
    .shadow_read_slot          (read_slot),
    .shadow_read_width_log2    (read_q.op.width_log2),
    .shadow_write_en           (init_active_q || do_shadow),
    .shadow_write_slot         (init_active_q ? init_slot : dst_base),
    .shadow_write_width_log2   (init_active_q ? 2'd2 : commit_op.width_log2),
    .search_valid              (keybld_writer_search_valid_q5),
    .check_commit              (commit && op_is_check && !commit_skip_q),
    .shadow_corrected          (shadow_single != '0),
    .shadow_failed             (read_failed)
);
