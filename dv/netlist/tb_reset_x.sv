// Netlist reset check: from unknown state, every control output is known once reset is applied.
module tb_reset_x;
  import sol_pkg::*;

  localparam int RESET_CYCLES = 20;
  localparam int RUN_CYCLES = 200;
  localparam int SETTLE_CYCLES = 4;  // reset synchronizer and output flops

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // QUIET INPUTS
  logic s_axis_req_tvalid = 1'b0;
  logic [HDR_W-1:0] s_axis_req_tdata = '0;
  logic [REQ_USER_W-1:0] s_axis_req_tuser = '0;
  logic s_axis_cmd_tvalid = 1'b0;
  logic [CMD_W-1:0] s_axis_cmd_tdata = '0;
  logic s_axis_cmd_tlast = 1'b0;
  logic m_axis_cpl_tready = 1'b1;
  logic s_axil_awvalid = 1'b0;
  logic [CSR_ADDR_W-1:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_wvalid = 1'b0;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_bready = 1'b1;
  logic s_axil_arvalid = 1'b0;
  logic [CSR_ADDR_W-1:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_rready = 1'b1;

  // OUTPUTS
  logic s_axis_req_tready;
  logic m_axis_res_tvalid;
  logic [RES_W-1:0] m_axis_res_tdata;
  logic s_axis_cmd_tready;
  logic m_axis_cpl_tvalid;
  logic [CPL_W-1:0] m_axis_cpl_tdata;
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic irq;

  sol_tcam_top u_dut (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_req_tvalid(s_axis_req_tvalid),
    .s_axis_req_tready(s_axis_req_tready),
    .s_axis_req_tdata (s_axis_req_tdata),
    .s_axis_req_tuser (s_axis_req_tuser),
    .m_axis_res_tvalid(m_axis_res_tvalid),
    .m_axis_res_tdata (m_axis_res_tdata),
    .s_axis_cmd_tvalid(s_axis_cmd_tvalid),
    .s_axis_cmd_tready(s_axis_cmd_tready),
    .s_axis_cmd_tdata (s_axis_cmd_tdata),
    .s_axis_cmd_tlast (s_axis_cmd_tlast),
    .m_axis_cpl_tvalid(m_axis_cpl_tvalid),
    .m_axis_cpl_tready(m_axis_cpl_tready),
    .m_axis_cpl_tdata (m_axis_cpl_tdata),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_awprot    (s_axil_awprot),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_wdata     (s_axil_wdata),
    .s_axil_wstrb     (s_axil_wstrb),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_araddr    (s_axil_araddr),
    .s_axil_arprot    (s_axil_arprot),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .irq              (irq)
  );

  always #1.25 clk = ~clk;

  // CONTROL OUTPUTS
  logic [8:0] control;
  assign control = {
    s_axis_req_tready,
    s_axis_cmd_tready,
    m_axis_res_tvalid,
    m_axis_cpl_tvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid
  };

  int unknown_cycles = 0;

  task automatic check_known(string phase, int cycle);
    if ($isunknown(control) || $isunknown(irq)) begin
      unknown_cycles++;
      $error("%s cycle %0d: control outputs %b, irq %b", phase, cycle, control, irq);
    end
  endtask

  // SEQUENCE
  // Two clocks run from the unknown state before reset falls, so that its
  // edge reaches every flop. Outputs are sampled at the falling clock edge,
  // and must be known within the reset pulse too, since the reset is
  // asynchronous.
  initial begin
    repeat (2) @(negedge clk);
    rst_n = 1'b0;

    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= SETTLE_CYCLES) begin
        check_known("reset", cycle);
      end
    end

    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("run", cycle);
    end

    if (unknown_cycles == 0) begin
      $display("reset from X: every control output known over %0d cycles", RUN_CYCLES);
    end else begin
      $error("reset from X: %0d cycles with unknown control outputs", unknown_cycles);
    end
    $finish;
  end

endmodule
