// Proof harness of the counter unit against a reference of the counts since each zeroing.
module sol_fv_stats
  import sol_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  lookup_valid,
    input logic          [NUM_CNT_KINDS-1:0]     lookup_win,
    input cnt_id_t       [NUM_CNT_KINDS-1:0]     lookup_id,
    input logic          [    PKT_LEN_W-1:0]     lookup_len,
    input logic                                  cpl_valid,
    input seq_t                                  cpl_seq,
    input logic                                  req_valid,
    input stats_req_t                            req,
    input stats_inject_t                         inject,
    input seq_t                                  boundary_guess
);
  localparam int NUM_IDS = 2;
  localparam int PKT_W = 4;
  localparam int BYTE_W = 4;
  localparam int LEN_W = 3;  // packet lengths 0 to 7 in the proof
  localparam int INDEX_W = $clog2(NUM_IDS);
  localparam int RESPONSE_CYCLES = 40;
  localparam int WAIT_W = $clog2(RESPONSE_CYCLES + 1);

  typedef logic [INDEX_W-1:0] index_t;

  function automatic logic seq_before(seq_t first, seq_t second);
    seq_t difference;
    difference = first - second;
    return difference[SEQ_W-1];
  endfunction

  // DESIGN
  stats_upd_t result_stats_upd_q11;
  logic stats_csr_resp_valid;
  stats_resp_t stats_csr_resp;
  logic stats_csr_inject_used;
  logic [NUM_CNT_KINDS-1:0] stats_csr_uncorrectable;
  cnt_id_t [NUM_CNT_KINDS-1:0] stats_csr_err_index;

  sol_stats #(
      .NUM_IDS(NUM_IDS),
      .PKT_W  (PKT_W),
      .BYTE_W (BYTE_W)
  ) u_stats (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .result_stats_upd_q11   (result_stats_upd_q11),
      .cmd_stats_cpl_valid    (cpl_valid),
      .cmd_stats_cpl_seq      (cpl_seq),
      .csr_stats_req_valid    (req_valid),
      .csr_stats_req          (req),
      .stats_csr_resp_valid   (stats_csr_resp_valid),
      .stats_csr_resp         (stats_csr_resp),
      .csr_stats_inject       (inject),
      .stats_csr_inject_used  (stats_csr_inject_used),
      .stats_csr_uncorrectable(stats_csr_uncorrectable),
      .stats_csr_err_index    (stats_csr_err_index)
  );

  // LOOKUPS AND COMPLETIONS
  // Sequence numbers are given at stage 11 in order. A completion may carry
  // a commit sequence ahead of stage 11 by the lookups still in the pipe,
  // which then must reach stage 11 within the pipe's length. While one such
  // debt is open its deadline stands, so a later completion never delays it.
  localparam int PIPE_CYCLES = STG_STATS;
  localparam int DEADLINE_W = $clog2(PIPE_CYCLES + 1);

  seq_t next_seq_q;  // first lookup not yet at stage 11
  seq_t commit_seq_q;
  logic commit_seen_q;
  logic owed_q;  // lookups below commit_seq_q still to come
  logic [DEADLINE_W-1:0] deadline_q;
  seq_t next_seq;
  logic owed;

  assign next_seq = next_seq_q + seq_t'(lookup_valid);
  assign owed = seq_before(next_seq, cpl_valid ? cpl_seq : commit_seq_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq_q <= SEQ_START;
      commit_seq_q <= SEQ_START;
      commit_seen_q <= 1'b0;
      owed_q <= 1'b0;
      deadline_q <= '0;
    end else begin
      next_seq_q <= next_seq;
      if (cpl_valid) begin
        commit_seq_q <= cpl_seq;
        commit_seen_q <= 1'b1;
      end
      owed_q <= owed;
      if (owed && !owed_q) begin
        deadline_q <= DEADLINE_W'(PIPE_CYCLES - 2);
      end else if (owed && deadline_q != '0) begin
        deadline_q <= deadline_q - 1'b1;
      end
    end
  end

  always_comb begin
    result_stats_upd_q11 = '0;
    result_stats_upd_q11.valid = lookup_valid;
    result_stats_upd_q11.seq = next_seq_q;
    result_stats_upd_q11.win = lookup_win;
    result_stats_upd_q11.id = lookup_id;
    result_stats_upd_q11.len = lookup_len;
  end

  // OPEN REQUEST
  logic open_q;
  stats_req_t req_q;
  logic [WAIT_W-1:0] wait_q;  // cycles since the request
  seq_t entry_seq_q;
  logic entry_commit_seen_q;
  seq_t entry_commit_q;
  logic boundary_seen_q;
  seq_t boundary_q;
  seq_t guess_q;
  logic response;
  stats_req_t req_now;
  seq_t guess_now;
  logic window;

  assign response = stats_csr_resp_valid && open_q;
  assign window = open_q || req_valid;
  assign req_now = req_valid ? req : req_q;
  assign guess_now = req_valid ? boundary_guess : guess_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      req_q <= '0;
      wait_q <= '0;
      entry_seq_q <= '0;
      entry_commit_seen_q <= 1'b0;
      entry_commit_q <= '0;
      boundary_seen_q <= 1'b0;
      boundary_q <= '0;
      guess_q <= '0;
    end else begin
      if (req_valid) begin
        open_q <= 1'b1;
        req_q <= req;
        wait_q <= WAIT_W'(1);
        entry_seq_q <= next_seq_q;
        entry_commit_seen_q <= commit_seen_q;
        entry_commit_q <= commit_seq_q;
        guess_q <= boundary_guess;
      end else if (response) begin
        open_q <= 1'b0;
      end else if (open_q && wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
      if (stats_csr_resp_valid) begin
        boundary_seen_q <= 1'b1;
        boundary_q <= stats_csr_resp.boundary;
      end
    end
  end

  // REFERENCE COUNTS
  // The boundary is guessed when the request enters, and traces in which the
  // response names another boundary are dropped, so every boundary is checked
  // by some guess. At the guessed lookup the reference copies the requested
  // kind's counts and zeroes what the request clears.
  logic [NUM_CNT_KINDS-1:0][NUM_IDS-1:0][PKT_W-1:0] ref_pkts_q;
  logic [NUM_CNT_KINDS-1:0][NUM_IDS-1:0][BYTE_W-1:0] ref_bytes_q;
  logic [NUM_IDS-1:0][PKT_W-1:0] snap_pkts_q;  // requested kind at the guess
  logic [NUM_IDS-1:0][BYTE_W-1:0] snap_bytes_q;
  logic reached_q;
  logic [NUM_CNT_KINDS-1:0][NUM_IDS-1:0] lost_q;
  logic [NUM_CNT_KINDS-1:0][NUM_IDS-1:0] lost_in_window_q;

  logic reached;
  logic snap_now;
  logic [NUM_IDS-1:0][PKT_W-1:0] snap_pkts;
  logic [NUM_IDS-1:0][BYTE_W-1:0] snap_bytes;
  logic [NUM_CNT_KINDS-1:0][NUM_IDS-1:0][PKT_W-1:0] ref_pkts;
  logic [NUM_CNT_KINDS-1:0][NUM_IDS-1:0][BYTE_W-1:0] ref_bytes;
  logic [NUM_CNT_KINDS-1:0][NUM_IDS-1:0] lost;
  logic [NUM_CNT_KINDS-1:0][NUM_IDS-1:0] lost_in_window;
  index_t req_index;
  index_t req_now_index;
  logic [PKT_W-1:0] expect_pkts;
  logic [BYTE_W-1:0] expect_bytes;
  logic expect_known;
  logic restore;

  assign reached = window && (reached_q || next_seq_q == guess_now);
  assign snap_now = reached && !reached_q;
  assign snap_pkts = snap_now ? ref_pkts_q[req_now.kind] : snap_pkts_q;
  assign snap_bytes = snap_now ? ref_bytes_q[req_now.kind] : snap_bytes_q;
  assign req_index = index_t'(req_q.id);
  assign req_now_index = index_t'(req_now.id);
  assign restore = response && reached && stats_csr_resp.error
      && (req_q.clear || req_q.clear_kind);

  // Expected counts before this cycle's lookup, which follows the boundary
  always_comb begin
    expect_pkts = snap_pkts[req_index];
    expect_bytes = snap_bytes[req_index];
    expect_known = !lost_q[req_q.kind][req_index] && !lost_in_window_q[req_q.kind][req_index]
        && !(stats_csr_uncorrectable[req_q.kind]
        && index_t'(stats_csr_err_index[req_q.kind]) == req_index);
  end

  always_comb begin
    ref_pkts = ref_pkts_q;
    ref_bytes = ref_bytes_q;
    lost = lost_q;
    lost_in_window = lost_in_window_q;

    // Restarted words
    for (int kind = 0; kind < NUM_CNT_KINDS; kind++) begin
      if (stats_csr_uncorrectable[kind]) begin
        lost[kind][index_t'(stats_csr_err_index[kind])] = 1'b1;
        if (window) begin
          lost_in_window[kind][index_t'(stats_csr_err_index[kind])] = 1'b1;
        end
      end
    end

    // Zeroing at the guessed boundary
    if (snap_now && req_now.clear_kind) begin
      ref_pkts[req_now.kind] = '0;
      ref_bytes[req_now.kind] = '0;
    end else if (snap_now && req_now.clear) begin
      ref_pkts[req_now.kind][req_now_index] = '0;
      ref_bytes[req_now.kind][req_now_index] = '0;
    end

    // This cycle's lookup
    if (lookup_valid) begin
      for (int kind = 0; kind < NUM_CNT_KINDS; kind++) begin
        if (lookup_win[kind]) begin
          ref_pkts[kind][index_t'(lookup_id[kind])] += 1'b1;
          ref_bytes[kind][index_t'(lookup_id[kind])] += BYTE_W'(lookup_len);
        end
      end
    end

    // A read that found its copy uncorrectable zeroes nothing
    for (int index = 0; index < NUM_IDS; index++) begin
      if (restore && (req_q.clear_kind || index_t'(index) == req_index)) begin
        ref_pkts[req_q.kind][index] += snap_pkts[index];
        ref_bytes[req_q.kind][index] += snap_bytes[index];
      end
    end

    // Marks of words that restarted before a zeroing
    for (int index = 0; index < NUM_IDS; index++) begin
      if (response && !stats_csr_resp.error
          && (req_q.clear_kind || (req_q.clear && index_t'(index) == req_index))) begin
        lost[req_q.kind][index] = lost_in_window[req_q.kind][index];
      end
    end
    if (response) begin
      lost_in_window = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_pkts_q <= '0;
      ref_bytes_q <= '0;
      lost_q <= '0;
      lost_in_window_q <= '0;
      snap_pkts_q <= '0;
      snap_bytes_q <= '0;
      reached_q <= 1'b0;
    end else begin
      ref_pkts_q <= ref_pkts;
      ref_bytes_q <= ref_bytes;
      lost_q <= lost;
      lost_in_window_q <= lost_in_window;
      snap_pkts_q <= snap_pkts;
      snap_bytes_q <= snap_bytes;
      reached_q <= reached && !response;
    end
  end

  // PROPERTIES
  logic exact;
  logic read_exact_ok;
  logic read_clear_exact_ok;
  logic clear_kind_ok;
  logic error_ok;
  logic no_error_ok;
  logic no_uncorrectable_ok;
  logic requested_ok;
  logic bound_ok;
  logic after_entry_ok;
  logic after_commit_ok;
  logic seen_ok;
  logic order_ok;

  assign exact = stats_csr_resp.pkts == CNT_PKT_W'(expect_pkts)
      && stats_csr_resp.bytes == CNT_BYTE_W'(expect_bytes);
  assign read_exact_ok = !(response && reached && !req_q.clear && !req_q.clear_kind
      && !stats_csr_resp.error && expect_known) || exact;
  assign read_clear_exact_ok = !(response && reached && req_q.clear && !req_q.clear_kind
      && !stats_csr_resp.error && expect_known) || exact;
  assign clear_kind_ok = !(response && req_q.clear_kind)
      || (stats_csr_resp.pkts == '0 && stats_csr_resp.bytes == '0);
  assign error_ok = !(stats_csr_resp_valid && stats_csr_resp.error)
      || (stats_csr_resp.pkts == '0 && stats_csr_resp.bytes == '0);
  assign no_error_ok = !(stats_csr_resp_valid && stats_csr_resp.error);
  assign no_uncorrectable_ok = stats_csr_uncorrectable == '0;
  assign requested_ok = !stats_csr_resp_valid || open_q;
  assign bound_ok = !open_q || stats_csr_resp_valid || wait_q < WAIT_W'(RESPONSE_CYCLES);
  assign after_entry_ok = !response || !seq_before(stats_csr_resp.boundary, entry_seq_q);
  assign after_commit_ok = !(response && entry_commit_seen_q)
      || !seq_before(stats_csr_resp.boundary, entry_commit_q);
  assign seen_ok = !response || !seq_before(next_seq_q, stats_csr_resp.boundary);
  assign order_ok = !(stats_csr_resp_valid && boundary_seen_q)
      || !seq_before(stats_csr_resp.boundary, boundary_q);

  stats_read_exact :
  assert property (@(posedge clk) !rst_n || read_exact_ok);
  stats_read_clear_exact :
  assert property (@(posedge clk) !rst_n || read_clear_exact_ok);
  stats_clear_kind_no_counts :
  assert property (@(posedge clk) !rst_n || clear_kind_ok);
  stats_error_no_counts :
  assert property (@(posedge clk) !rst_n || error_ok);
`ifndef SOL_FV_STATS_INJECT
  stats_no_error :
  assert property (@(posedge clk) !rst_n || no_error_ok);
  stats_no_uncorrectable :
  assert property (@(posedge clk) !rst_n || no_uncorrectable_ok);
`endif
  stats_response_requested :
  assert property (@(posedge clk) !rst_n || requested_ok);
  stats_response_bound :
  assert property (@(posedge clk) !rst_n || bound_ok);
  stats_boundary_after_entry :
  assert property (@(posedge clk) !rst_n || after_entry_ok);
  stats_boundary_after_commit :
  assert property (@(posedge clk) !rst_n || after_commit_ok);
  stats_boundary_seen :
  assert property (@(posedge clk) !rst_n || seen_ok);
  stats_boundary_order :
  assert property (@(posedge clk) !rst_n || order_ok);

  // ENVIRONMENT
  // Completions leave in commit order, at most one pipe's worth of lookups
  // ahead of stage 11, and no new debt is taken while one is open.
  logic cpl_legal;
  logic debt_paid;

  assign cpl_legal = !cpl_valid || (!seq_before(cpl_seq, commit_seq_q)
      && !seq_before(next_seq_q + seq_t'(PIPE_CYCLES), cpl_seq)
      && (!owed_q || cpl_seq == commit_seq_q));
  assign debt_paid = !owed_q || deadline_q != '0 || !owed;

  environment_small_lengths :
  assume property (@(posedge clk) lookup_len[PKT_LEN_W-1:LEN_W] == '0);
  environment_request_idle :
  assume property (@(posedge clk) !rst_n || !req_valid || !open_q);
  environment_cpl_order :
  assume property (@(posedge clk) !rst_n || cpl_legal);
  environment_pipe_length :
  assume property (@(posedge clk) !rst_n || debt_paid);
  environment_boundary_guess :
  assume property (@(posedge clk) !rst_n || !response || stats_csr_resp.boundary == guess_q);
`ifndef SOL_FV_STATS_INJECT
  environment_no_inject :
  assume property (@(posedge clk) inject.flips == '0);
`endif

  // COVER
  cover_read_counts :
  cover property (@(posedge clk) rst_n && response && !req_q.clear && !req_q.clear_kind
      && stats_csr_resp.pkts > 2 && stats_csr_resp.bytes != '0);
  cover_read_after_clear :
  cover property (@(posedge clk) rst_n && response && boundary_seen_q && req_q.clear
      && stats_csr_resp.pkts != '0);
  cover_clear_kind :
  cover property (@(posedge clk) rst_n && response && req_q.clear_kind && lookup_valid);
  cover_boundary_at_commit :
  cover property (@(posedge clk) rst_n && response && entry_commit_seen_q
      && seq_before(entry_seq_q, entry_commit_q)
      && stats_csr_resp.boundary == entry_commit_q);
  cover_boundary_past_entry :
  cover property (@(posedge clk) rst_n && response && !req_q.clear_kind
      && seq_before(entry_seq_q, stats_csr_resp.boundary) && stats_csr_resp.pkts != '0);
`ifdef SOL_FV_STATS_INJECT
  cover_read_error :
  cover property (@(posedge clk) rst_n && response && stats_csr_resp.error);
  cover_uncorrectable :
  cover property (@(posedge clk) rst_n && stats_csr_uncorrectable != '0);
`endif

`ifdef FORMAL
  // RESET
  logic formal_start_q = 1'b1;

  always_ff @(posedge clk) begin
    formal_start_q <= 1'b0;
  end

  always_comb begin
    if (formal_start_q) assume (!rst_n);
  end
`endif

endmodule
