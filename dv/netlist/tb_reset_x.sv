// Netlist reset from unknown state

module tb_reset_x;
  import rl_pkg::*;
  import rl_tb_pkg::*;

  localparam int unsigned UnknownCycles = 4;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned SettleCycles = 512;
  localparam int unsigned CreditLimit = SpecSweep + 4096;
  localparam int unsigned ErrorLimit = 20;

  logic clk_i;
  logic rst_ni;

  logic req_valid_i;
  mesh_req_t req_flit_i;
  logic req_credit_o;
  logic snp_valid_o;
  mesh_snp_t snp_flit_o;
  logic snp_credit_i;
  logic cmp_valid_o;
  mesh_cmp_out_t cmp_flit_o;
  logic cmp_credit_i;
  logic rsp_valid_i;
  mesh_cmp_in_t rsp_flit_i;
  logic rsp_credit_o;
  logic din_valid_i;
  mesh_dat_in_t din_flit_i;
  logic din_credit_o;
  logic dout_valid_o;
  mesh_dat_out_t dout_flit_o;
  logic dout_credit_i;
  axi_req_t axi_req_o;
  axi_rsp_t axi_rsp_i;
  apb_req_t apb_req_i;
  apb_rsp_t apb_rsp_o;
  logic irq_o;
  obs_t obs_o;

  tb_netlist_dut #(
      .Cfg(TbCfg)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_i),
      .req_flit_i   (req_flit_i),
      .req_credit_o (req_credit_o),
      .snp_valid_o  (snp_valid_o),
      .snp_flit_o   (snp_flit_o),
      .snp_credit_i (snp_credit_i),
      .cmp_valid_o  (cmp_valid_o),
      .cmp_flit_o   (cmp_flit_o),
      .cmp_credit_i (cmp_credit_i),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_flit_i   (rsp_flit_i),
      .rsp_credit_o (rsp_credit_o),
      .din_valid_i  (din_valid_i),
      .din_flit_i   (din_flit_i),
      .din_credit_o (din_credit_o),
      .dout_valid_o (dout_valid_o),
      .dout_flit_o  (dout_flit_o),
      .dout_credit_i(dout_credit_i),
      .axi_req_o    (axi_req_o),
      .axi_rsp_i    (axi_rsp_i),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .irq_o        (irq_o),
      .obs_o        (obs_o)
  );

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  int unsigned errors;
  int unsigned checks;
  string first_error;
  int unsigned req_credits;
  int unsigned rsp_credits;
  int unsigned din_credits;
  int unsigned first_credit;
  int unsigned last_credit;
  bit credit_seen;

  // Name the control outputs: the first group must be low in reset, the second only known
  localparam int unsigned QuietCount = 13;
  localparam int unsigned ShownCount = 5;
  localparam string QuietNames[QuietCount] = '{
      "req_credit_o",
      "rsp_credit_o",
      "din_credit_o",
      "snp_valid_o",
      "cmp_valid_o",
      "dout_valid_o",
      "aw_valid",
      "w_valid",
      "ar_valid",
      "b_ready",
      "r_ready",
      "pready",
      "irq_o"
  };
  localparam string ShownNames[ShownCount] = '{
      "obs issue_valid",
      "obs llc_blocks_closed",
      "obs sf_blocks_closed",
      "obs llc_any_closed",
      "obs sf_any_closed"
  };

  function automatic void check_controls(string phase, int unsigned cycle, bit in_reset);
    logic quiet[QuietCount];
    logic shown[ShownCount];
    quiet = '{
        req_credit_o,
        rsp_credit_o,
        din_credit_o,
        snp_valid_o,
        cmp_valid_o,
        dout_valid_o,
        axi_req_o.aw_valid,
        axi_req_o.w_valid,
        axi_req_o.ar_valid,
        axi_req_o.b_ready,
        axi_req_o.r_ready,
        apb_rsp_o.pready,
        irq_o
    };
    shown = '{
        obs_o.issue_valid,
        obs_o.llc_blocks_closed,
        obs_o.sf_blocks_closed,
        obs_o.llc_any_closed,
        obs_o.sf_any_closed
    };
    foreach (quiet[index]) begin
      checks++;
      if ($isunknown(quiet[index]))
        error($sformatf("%s cycle %0d: %s is %b", phase, cycle, QuietNames[index], quiet[index]));
      else if (in_reset && quiet[index])
        error($sformatf("%s cycle %0d: %s is high in reset", phase, cycle, QuietNames[index]));
    end
    foreach (shown[index]) begin
      checks++;
      if ($isunknown(shown[index]))
        error($sformatf("%s cycle %0d: %s is %b", phase, cycle, ShownNames[index], shown[index]));
    end
  endfunction

  function automatic void error(string text);
    if (errors == 0) first_error = text;
    if (errors < ErrorLimit) $display("ERROR %s", text);
    errors++;
  endfunction

  task automatic finish();
    $display("checked %0d control bits, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS reset_x");
      $finish;
    end
    $display("FAIL reset_x: %s", first_error);
    $fatal(1, "reset_x failed");
  endtask

  initial begin
    // Start with every input unknown, reset included
    rst_ni = 1'bx;
    req_valid_i = 1'bx;
    req_flit_i = 'x;
    rsp_valid_i = 1'bx;
    rsp_flit_i = 'x;
    din_valid_i = 1'bx;
    din_flit_i = 'x;
    snp_credit_i = 1'bx;
    cmp_credit_i = 1'bx;
    dout_credit_i = 1'bx;
    axi_rsp_i = 'x;
    apb_req_i = 'x;
    $display("reset_x: %s build, %0d unknown cycles, %0d reset cycles, sweep of %0d", BuildName,
             UnknownCycles, ResetCycles, SpecSweep);
    repeat (UnknownCycles) @(negedge clk_i);

    // Assert reset and idle the handshakes, leaving every payload unknown
    rst_ni = 1'b0;
    req_valid_i = 1'b0;
    rsp_valid_i = 1'b0;
    din_valid_i = 1'b0;
    snp_credit_i = 1'b0;
    cmp_credit_i = 1'b0;
    dout_credit_i = 1'b0;
    axi_rsp_i.aw_ready = 1'b1;
    axi_rsp_i.w_ready = 1'b1;
    axi_rsp_i.ar_ready = 1'b1;
    axi_rsp_i.b_valid = 1'b0;
    axi_rsp_i.r_valid = 1'b0;
    apb_req_i.psel = 1'b0;
    apb_req_i.penable = 1'b0;
    #1;
    check_controls("reset", 0, 1'b1);
    for (int unsigned cycle = 1; cycle <= ResetCycles; cycle++) begin
      @(negedge clk_i);
      check_controls("reset", cycle, 1'b1);
    end
    $display("reset_x: reset held %0d cycles, %0d errors", ResetCycles, errors);

    // Release reset and count credits until all are handed out
    rst_ni = 1'b1;
    for (int unsigned cycle = 1; cycle <= CreditLimit; cycle++) begin
      @(posedge clk_i);
      #1;
      if (req_credit_o === 1'b1) req_credits++;
      if (rsp_credit_o === 1'b1) rsp_credits++;
      if (din_credit_o === 1'b1) din_credits++;
      if (!credit_seen && (req_credit_o === 1'b1 || rsp_credit_o === 1'b1 || din_credit_o === 1'b1))
      begin
        credit_seen  = 1'b1;
        first_credit = cycle;
      end
      @(negedge clk_i);
      check_controls("run", cycle, 1'b0);
      if (cycle % 256 == 0)
        $display(
            "reset_x: cycle %0d, credits %0d %0d %0d, %0d errors",
            cycle,
            req_credits,
            rsp_credits,
            din_credits,
            errors
        );
      if (req_credits >= SpecReqCredits && rsp_credits >= SpecRspCredits &&
          din_credits >= SpecDinCredits && last_credit == 0)
        last_credit = cycle;
      if (last_credit != 0 && cycle >= last_credit + SettleCycles) break;
      if (errors >= ErrorLimit) break;
    end
    $display("reset_x: first credit %0d cycles after release, all credits by cycle %0d",
             first_credit, last_credit);
    $display("MEASURE reset_x_credits %0d %0d %0d", req_credits, rsp_credits, din_credits);
    if (last_credit == 0)
      error($sformatf(
            "credits not all handed out within %0d cycles (%0d %0d %0d)",
            CreditLimit,
            req_credits,
            rsp_credits,
            din_credits
            ));
    else if (req_credits != SpecReqCredits || rsp_credits != SpecRspCredits ||
             din_credits != SpecDinCredits)
      error($sformatf(
            "credits handed out %0d %0d %0d, expected %0d %0d %0d",
            req_credits,
            rsp_credits,
            din_credits,
            SpecReqCredits,
            SpecRspCredits,
            SpecDinCredits
            ));
    finish();
  end
endmodule
