// Bound assertions of the slot writer's ports.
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
    input logic        [NUM_BANKS-1:0][ROW_IDX_W:0] writer_valid_count,
    input logic                                     writer_init_done,
    input logic                                     search_valid
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int INIT_LIMIT = 4096;
  localparam int PACE_OPS = 8;
  localparam int PACE_WINDOW = 8;
  localparam int PIPE_OPS = 5;  // capture to answer

  logic engine_accept;
  logic repair_accept;
  logic repair_waiting;
  logic paced;
  logic [3:0] engine_age_q;  // cycles since the last engine operation, saturating
  logic [3:0] engine_since_repair_q;
  logic [3:0] repair_wait_ops_q;
  logic [2:0] ops_open_q;
  logic stamp_seen_q;
  seq_t last_stamp_q;
  int unsigned init_cycles_q;
  int group_rows;

  assign engine_accept = cmd_writer_op_valid && writer_cmd_op_ready;
  assign repair_accept = writer_adram_refresh_ready || writer_scrub_refresh_ready ||
      writer_scrub_fix_ready;
  assign repair_waiting = (adram_writer_refresh_valid || scrub_writer_refresh_valid ||
      scrub_writer_fix_valid) && !repair_accept;
  assign paced = engine_age_q < 4'(PACE_WINDOW);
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
      stamp_seen_q <= 1'b0;
      last_stamp_q <= '0;
      init_cycles_q <= 0;
    end else begin
      ops_open_q <= ops_open_q + 3'(engine_accept) - 3'(writer_cmd_resp_valid);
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
    .writer_valid_count        (writer_valid_count),
    .writer_init_done          (writer_init_done),
    .search_valid              (keybld_writer_search_valid_q5)
);
