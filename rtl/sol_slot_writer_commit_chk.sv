// Bound assertions of the slot writer's commit, shadow store and delayed writes.
module sol_slot_writer_commit_chk
  import sol_pkg::*;
#(
    parameter int WORD_PARTS    = 3,
    parameter int ROTATE_COPIES = 3
) (
    // verilator lint_off UNUSEDSIGNAL
    // Whole port structs are bound, and only some fields are checked.
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     writer_cmd_resp_valid,
    input slot_resp_t                                               writer_cmd_resp,
    input logic                                                     writer_cmd_squash,
    input logic                                                     cmd_writer_squash_clear,
    input bank_write_t                                              writer_bank_write,
    input ad_write_t                                                writer_adram_write,
    input hit_op_t                                                  writer_csr_hit_op,
    input logic        [              NUM_BANKS-1:0][  ROW_IDX_W:0] writer_valid_count,
    input logic                                                     writer_csr_shadow_err,
    input slot_t                                                    writer_csr_shadow_err_slot,
    input logic                                                     writer_csr_shadow_fixed,
    input logic        [                        2:0]                writer_csr_inject_used,
    input logic                                                     init_active,
    input logic        [   MAX_GROUP*WORD_PARTS-1:0]                row_from_op,
    input logic        [   MAX_GROUP*WORD_PARTS-1:0]                row_from_shadow,
    input logic        [MAX_GROUP*ROTATE_COPIES-1:0][MAX_GROUP-1:0] shadow_rotate,
    input logic                                                     commit,
    input logic                                                     commit_engine,
    input logic                                                     commit_skip,
    input logic                                                     commit_move_written,
    input logic                                                     commit_move_failed,
    input logic                                                     effect_ad,
    input logic                                                     effect_poison,
    input hit_op_e                                                  effect_hit,
    input logic                                                     issue_valid,
    input slot_op_e                                                 issue_op,
    input logic                                                     shadow_read_en,
    input slot_t                                                    shadow_read_slot,
    input logic        [                        1:0]                shadow_read_width_log2,
    input logic                                                     shadow_write_en,
    input logic                                                     shadow_write_busy,
    input slot_t                                                    shadow_write_slot,
    input logic        [                        1:0]                shadow_write_width_log2,
    input logic        [              MAX_GROUP-1:0]                shadow_write_row_en,
    input logic                                                     check_commit,
    input logic                                                     shadow_corrected,
    input logic                                                     shadow_failed,
    input bank_map_t                                                bank_map,
    input logic                                                     lost_read_en,
    input slot_t                                                    lost_read_slot,
    input logic                                                     commit_reads_shadow,
    input slot_t                                                    commit_source,
    input logic        [              MAX_GROUP-1:0]                commit_failed_rows,
    input logic                                                     commit_refresh,
    input logic                                                     commit_poison_flag,
    input logic                                                     commit_ad_write
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int READ_TO_COMMIT = 3;  // shadow read to the write request
  localparam int LANE_W = $clog2(MAX_GROUP);

  logic effect_q;  // the cycle after a commit, that of its bank write
  logic [MAX_GROUP-1:0] write_lanes;
  logic [BANK_W+ROW_IDX_W-LANE_W-1:0] write_quad;
  logic [READ_TO_COMMIT-1:0] recent_read;
  logic [READ_TO_COMMIT-1:0][BANK_W+ROW_IDX_W-LANE_W-1:0] recent_quad;
  logic [READ_TO_COMMIT-1:0][MAX_GROUP-1:0] recent_lanes;
  logic [READ_TO_COMMIT-1:1] recent_read_q;
  logic [READ_TO_COMMIT-1:1][BANK_W+ROW_IDX_W-LANE_W-1:0] recent_quad_q;
  logic [READ_TO_COMMIT-1:1][MAX_GROUP-1:0] recent_lanes_q;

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

  assign write_quad = quad_of(shadow_write_slot);
  assign write_lanes = lanes_of(shadow_write_slot.row[LANE_W-1:0], shadow_write_width_log2);

  // Shadow reads of this and the last cycles, index 1 the cycle before
  assign recent_read = {recent_read_q, shadow_read_en};
  assign recent_quad = {recent_quad_q, quad_of(shadow_read_slot)};
  assign recent_lanes = {
    recent_lanes_q, lanes_of(shadow_read_slot.row[LANE_W-1:0], shadow_read_width_log2)
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_read_q <= '0;
      effect_q <= 1'b0;
    end else begin
      recent_read_q[1] <= shadow_read_en;
      for (int ago = 2; ago < READ_TO_COMMIT; ago++) begin
        recent_read_q[ago] <= recent_read_q[ago-1];
      end
      effect_q <= commit;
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

  // REGISTER COPIES
  init_clears_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_active |-> row_from_shadow == '0 && row_from_op == '0)
  else $error("rows not cleared through the initialization");

  row_selects_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (row_from_op & row_from_shadow) == '0)
  else $error("row takes both the operation and the shadow word");

  row_select_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_from_op == {(MAX_GROUP * WORD_PARTS) {row_from_op[0]}} &&
      row_from_shadow == {(MAX_GROUP * WORD_PARTS) {row_from_shadow[0]}})
  else $error("row select copies differ");

  for (genvar copy = 0; copy < MAX_GROUP * ROTATE_COPIES; copy++) begin : g_rotate
    rotate_copies :
    assert property (@(posedge clk) disable iff (!rst_n) shadow_rotate[copy] == shadow_rotate[0])
    else $error("rotation copy %0d differs", copy);

    rotate_of_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_write_en |->
        shadow_rotate[copy] == MAX_GROUP'(1) << shadow_write_slot.row[LANE_W-1:0])
    else $error("rotation copy %0d does not match the write slot", copy);
  end

  // BANK WRITES
  bank_write_cause :
  assert property (@(posedge clk) disable iff (!rst_n) writer_bank_write.en |-> $past(
      init_active
  ) || effect_q)
  else $error("bank write outside an operation");

  shadow_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(shadow_read_en && shadow_write_busy))
  else $error("shadow read in the cycle of a staged write");

  // The first read after the sweep comes a cycle after the last quad's
  // write, so no read shows a busy bit that misses the sweep. The bit is
  // checked against every request instead.
  shadow_busy_of_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> shadow_write_busy == $past(shadow_write_en))
  else $error("shadow busy bit differs from the last write request");

  // A read commits READ_TO_COMMIT cycles later and the RAMs take the write
  // one cycle after its request. A read of the same words in the cycle of
  // the request or just before it came from a younger operation, which then
  // misses the write.
  for (genvar ago = 0; ago < READ_TO_COMMIT; ago++) begin : g_stale
    stale_shadow_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        shadow_write_en && recent_read[ago] |->
        recent_quad[ago] != write_quad || (recent_lanes[ago] & write_lanes) == '0)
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

  // LOST MARKS
  // A reference of every row's mark, kept from the finds and the shadow
  // writes. A find counts when its group holds an entry with an
  // uncorrectable row not marked yet, and then marks and names the first
  // such entry's uncorrectable rows.
  logic [NUM_ROWS-1:0] lost_q;
  logic [1:0] entry_width_log2_q;
  logic find;
  logic find_count;
  logic [MAX_GROUP-1:0] find_marks;
  slot_t find_slot;
  logic count_q;
  slot_t count_slot_q;

  assign find = commit_reads_shadow && shadow_failed;

  always_ff @(posedge clk) begin
    if (lost_read_en) begin
      entry_width_log2_q <= bank_map[lost_read_slot.bank].assigned ?
          table_width_log2(bank_map[lost_read_slot.bank].table_id) : 2'd0;
    end
  end

  always_comb begin
    int base;
    int first;
    base  = int'(commit_source.bank) * BANK_ROWS + int'(commit_source.row);
    first = -1;
    for (int row = 0; row < MAX_GROUP; row++) begin
      if (first < 0 && commit_failed_rows[row] && base + row < NUM_ROWS) begin
        if (!lost_q[base+row]) first = row;
      end
    end
    find_marks = '0;
    find_slot  = commit_source;
    for (int row = MAX_GROUP - 1; row >= 0; row--) begin
      if (first >= 0 && commit_failed_rows[row] &&
          ((base + row) >> entry_width_log2_q) == ((base + first) >> entry_width_log2_q)) begin
        find_marks[row] = 1'b1;
        find_slot.row   = commit_source.row | row_idx_t'(row);
      end
    end
    find_count = find && first >= 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q  <= '0;
      count_q <= 1'b0;
    end else begin
      count_q <= find_count;
      for (int row = 0; row < MAX_GROUP; row++) begin
        if (shadow_write_en && shadow_write_row_en[row] &&
            row < (1 << shadow_write_width_log2)) begin
          lost_q[int'(shadow_write_slot.bank)*BANK_ROWS+int'(shadow_write_slot.row)+row] <= 1'b0;
        end
        if (find_count && find_marks[row]) begin
          lost_q[int'(commit_source.bank)*BANK_ROWS+int'(commit_source.row)+row] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (find_count) begin
      count_slot_q <= find_slot;
    end
  end

  shadow_count_of_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_csr_shadow_err == count_q && (!count_q || writer_csr_shadow_err_slot == count_slot_q))
  else $error("shadow error report differs from the marks, slot 0x%0h", $sampled(count_slot_q));

  // The words that a read found uncorrectable are never written back.
  failed_words_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_write_en && commit_reads_shadow |-> (shadow_write_row_en & commit_failed_rows) == '0)
  else $error("an uncorrectable shadow word was written back");

  // POISON
  // Only a refresh whose read failed, and whose request asks for it, writes
  // the data poisoned, and it writes nothing else.
  logic commit_poison;
  logic poison_q;

  assign commit_poison = commit_refresh && shadow_failed && commit_poison_flag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_q <= 1'b0;
    end else begin
      poison_q <= commit_poison;
    end
  end

  poison_of_failed_refresh :
  assert property (@(posedge clk) disable iff (!rst_n) effect_poison == poison_q)
  else $error("poisoned data write without a poisoning refresh, or none after one");

  poison_writes_data_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_poison |-> !shadow_write_en && writer_csr_inject_used[2:1] == '0 ##1
      !writer_bank_write.en && effect_ad)
  else $error("a poisoning refresh wrote more than its data");

  failed_refresh_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_refresh && shadow_failed && !commit_poison_flag |-> !shadow_write_en ##1
      !writer_bank_write.en && !effect_ad)
  else $error("a failed refresh without poison wrote");

  poison_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_adram_write.en && writer_adram_write.poison |-> writer_adram_write.data == '0)
  else $error("poisoned data write with data 0x%0h", $sampled(writer_adram_write.data));

  // AD_WRITE
  // The rewrite of a present route key reads no shadow word and writes the
  // whole group, so it never fails and keeps the hit bit.
  ad_write_reads_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == SOP_AD_WRITE |-> !shadow_read_en)
  else $error("AD_WRITE read the shadow store");

  ad_write_whole_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_ad_write |-> shadow_write_en && shadow_write_row_en == '1 ##1
      writer_bank_write.en && effect_ad && !effect_poison && effect_hit == HIT_NONE)
  else $error("AD_WRITE did not write its whole group");

  ad_write_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_ad_write && commit_engine |=> writer_cmd_resp_valid &&
      writer_cmd_resp.status == SOP_OK)
  else $error("AD_WRITE answered %0d", $sampled(writer_cmd_resp.status));

endmodule

bind sol_slot_writer_commit sol_slot_writer_commit_chk #(
    .WORD_PARTS   (WORD_PARTS),
    .ROTATE_COPIES(ROTATE_COPIES)
) u_sol_slot_writer_commit_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .writer_cmd_resp_valid     (writer_cmd_resp_valid),
    .writer_cmd_resp           (writer_cmd_resp),
    .writer_cmd_squash         (writer_cmd_squash),
    .cmd_writer_squash_clear   (cmd_writer_squash_clear),
    .writer_bank_write         (writer_bank_write),
    .writer_adram_write        (writer_adram_write),
    .writer_csr_hit_op         (writer_csr_hit_op),
    .writer_valid_count        (writer_valid_count),
    .writer_csr_shadow_err     (writer_csr_shadow_err),
    .writer_csr_shadow_err_slot(writer_csr_shadow_err_slot),
    .writer_csr_shadow_fixed   (writer_csr_shadow_fixed),
    .writer_csr_inject_used    (writer_csr_inject_used),
    .init_active               (init_active_q),
    .row_from_op               (row_from_op),
    .row_from_shadow           (row_from_shadow),
    .shadow_rotate             (shadow_rotate_q),
    .commit                    (commit),
    .commit_engine             (commit_q.engine),
    .commit_skip               (commit_skip_q),
    .commit_move_written       (commit_live && commit_q.engine && op_is_move && !read_failed),
    .commit_move_failed        (squash_set),
    .effect_ad                 (ad_pipe_q[0].en),
    .effect_poison             (ad_pipe_q[0].en && ad_pipe_q[0].poison),
    .effect_hit                (hit_pipe_q[0].op),
    .issue_valid               (issue_commit_op_valid),
    .issue_op                  (issue_commit_op.op),
    .shadow_read_en            (issue_commit_read_en),
    .shadow_read_slot          (issue_commit_read_slot),
    .shadow_read_width_log2    (issue_commit_read_width_log2),
    .shadow_write_en           (shadow_write_request),
    .shadow_write_busy         (shadow_write_busy_q),
    .shadow_write_slot         (init_active_q ? init_slot : dst_base),
    .shadow_write_width_log2   (init_active_q ? 2'd2 : commit_op.width_log2),
    .shadow_write_row_en       (init_active_q ? '1 : write_row_en),
    .check_commit              (commit && op_is_check && !commit_skip_q),
    .shadow_corrected          (shadow_single != '0),
    .shadow_failed             (read_failed),
    .bank_map                  (bankmap_writer_map),
    .lost_read_en              (lost_read_en),
    .lost_read_slot            (decode_q.op.src),
    .commit_reads_shadow       (commit_live && op_reads_shadow),
    .commit_source             (commit_op.src),
    .commit_failed_rows        (shadow_double),
    .commit_refresh            (commit_live && op_is_refresh),
    .commit_poison_flag        (commit_op.poison),
    .commit_ad_write           (commit_live && op_is_ad_write)
);
