// Assertions on the key builder intake and stage valid chain.
module sol_keybld_chk
  import sol_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axis_req_tvalid,
    input logic                  s_axis_req_tready,
    input logic [     HDR_W-1:0] s_axis_req_tdata,
    input logic [REQ_USER_W-1:0] s_axis_req_tuser,
    input seq_t                  keybld_csr_next_seq,
    input seq_t                  seq_plus,
    input seq_t                  lookup_seq_q1,
    input logic                  lookup_valid_q1,
    input logic                  lookup_valid_q2,
    input logic                  lookup_valid_q3,
    input logic                  lookup_valid_q4,
    input logic                  lookup_valid_q5,
    input logic [ NUM_BANKS-1:0] bank_en_q5
);

  logic req_accept;
  logic out_of_reset_q;

  assign req_accept = s_axis_req_tvalid && s_axis_req_tready;

  // READY
  // The assertions below are disabled by this flop and not by rst_n itself, so
  // that Verilator does not see rst_n used both as an async reset and as data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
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

  // Checked in reset as well, from the second clock edge on: before the first
  // edge a design that starts from random values has not applied its reset.
  a_ready :
  assert property (disable iff (1'b0)
                   ticked_q |-> s_axis_req_tready == out_of_reset_q);

  // REQUEST STREAM
  a_tvalid_known :
  assert property (!$isunknown(s_axis_req_tvalid));

  a_payload_known :
  assert property (s_axis_req_tvalid |-> !$isunknown({s_axis_req_tdata, s_axis_req_tuser}));

  // SEQUENCE NUMBERS
  a_seq_step :
  assert property (req_accept |=> keybld_csr_next_seq == $past(keybld_csr_next_seq) + 1'b1);

  a_seq_hold :
  assert property (!req_accept |=> $stable(keybld_csr_next_seq));

  a_seq_plus :
  assert property (seq_plus == keybld_csr_next_seq + 1'b1);

  a_seq_taken :
  assert property (req_accept |=> lookup_seq_q1 == $past(keybld_csr_next_seq));

  // VALID CHAIN
  a_valid_known :
  assert property (!$isunknown({lookup_valid_q1, lookup_valid_q2, lookup_valid_q3}));

  a_valid_known_late :
  assert property (!$isunknown({lookup_valid_q4, lookup_valid_q5, bank_en_q5}));

  a_valid_q1 :
  assert property (lookup_valid_q1 == $past(req_accept));

  a_valid_q2 :
  assert property (lookup_valid_q2 == $past(lookup_valid_q1));

  a_valid_q3 :
  assert property (lookup_valid_q3 == $past(lookup_valid_q2));

  a_valid_q4 :
  assert property (lookup_valid_q4 == $past(lookup_valid_q3));

  a_valid_q5 :
  assert property (lookup_valid_q5 == $past(lookup_valid_q4));

  a_bank_en_valid :
  assert property (|bank_en_q5 |-> lookup_valid_q5);

endmodule

bind sol_keybld sol_keybld_chk u_keybld_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axis_req_tvalid  (s_axis_req_tvalid),
    .s_axis_req_tready  (s_axis_req_tready),
    .s_axis_req_tdata   (s_axis_req_tdata),
    .s_axis_req_tuser   (s_axis_req_tuser),
    .keybld_csr_next_seq(keybld_csr_next_seq),
    .seq_plus           (seq_plus_q),
    .lookup_seq_q1      (lookup_id_q1.seq),
    .lookup_valid_q1    (lookup_valid_q1),
    .lookup_valid_q2    (lookup_valid_q2),
    .lookup_valid_q3    (lookup_valid_q3),
    .lookup_valid_q4    (lookup_valid_q4),
    .lookup_valid_q5    (lookup_valid_q5),
    .bank_en_q5         (bank_en_q5)
);
