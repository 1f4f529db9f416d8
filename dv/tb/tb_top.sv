// Top-level testbench

// Take the RTL top unless a netlist wrapper is named
`ifndef RL_TB_DUT
`define RL_TB_DUT rl_llc_top
`endif

module tb_top;
  import rl_pkg::*;
  import rl_tb_pkg::*;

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

  `RL_TB_DUT #(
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

  // Clock
  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  rl_tb_model model;
  rl_tb_mesh mesh;
  rl_tb_axi_mem memory;
  rl_tb_apb apb;
  rl_tb_core cores[$];

  string test_name;
  int unsigned seed;
  bit env_ready;
  longint unsigned watchdog_limit;
  longint unsigned request_limit;

  // Cleared by a test that breaks a software rule of the specification on purpose
  bit software_rules_kept = 1'b1;
  int unsigned checks;
  bit finished;
  bit reset_seen;

  // Random traffic state, used by the traffic tests
  bit traffic_on;
  int unsigned traffic_percent;
  int unsigned traffic_issued;
  int unsigned traffic_limit;
  line_addr_t traffic_pool[8][$];
  int unsigned traffic_domains;
  int unsigned traffic_mix;
  int unsigned traffic_fresh;

  // Drive the links from the models, one step a clock edge
  always @(posedge clk_i) begin
    if (env_ready && reset_seen && !finished) begin
      tb_cycle++;
      if (!rst_ni) begin
        check_quiet_in_reset();
      end else begin
        check_quiet_before_requests();
        mesh.sample(req_credit_o, snp_valid_o, snp_flit_o, cmp_valid_o, cmp_flit_o, rsp_credit_o,
                    din_credit_o, dout_valid_o, dout_flit_o, obs_o);
        memory.step(axi_req_o);
        apb.step(apb_rsp_o);
        if (traffic_on) traffic_step();
        mesh.step();
      end
      req_valid_i <= mesh.req_valid && rst_ni;
      req_flit_i <= mesh.req_flit;
      rsp_valid_i <= mesh.rsp_valid && rst_ni;
      rsp_flit_i <= mesh.rsp_flit;
      din_valid_i <= mesh.din_valid && rst_ni;
      din_flit_i <= mesh.din_flit;
      snp_credit_i <= mesh.snp_credit && rst_ni;
      cmp_credit_i <= mesh.cmp_credit && rst_ni;
      dout_credit_i <= mesh.dout_credit && rst_ni;
      axi_rsp_i <= rst_ni ? memory.rsp : '0;
      apb_req_i <= rst_ni ? apb.req : '0;

      if (tb_cycle % 20000 == 0)
        tb_info($sformatf(
                "progress: %0d requests, %0d grants checked, %0d memory reads",
                mesh.reqs_sent,
                model.grants_checked,
                memory.reads
                ));
      if (tb_cycle >= watchdog_limit) begin
        tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
        finish_test();
      end
      if (tb_errors >= 20) finish_test();
    end
  end

  // No port may offer or accept a transfer while the block is in reset
  function automatic void check_quiet_in_reset();
    if (req_credit_o || rsp_credit_o || din_credit_o) tb_error("credit handed out during reset");
    if (snp_valid_o || cmp_valid_o || dout_valid_o) tb_error("mesh flit sent during reset");
    if (axi_req_o.ar_valid || axi_req_o.aw_valid || axi_req_o.w_valid)
      tb_error("AXI request during reset");
    if (axi_req_o.r_ready || axi_req_o.b_ready) tb_error("RREADY or BREADY high during reset");
    if (apb_rsp_o.pready) tb_error("PREADY high during reset");
    if (irq_o) tb_error("interrupt high during reset");
  endfunction

  // Nothing leaves the block before its first request
  function automatic void check_quiet_before_requests();
    if (mesh.reqs_sent > 0) return;
    if (snp_valid_o || cmp_valid_o || dout_valid_o) tb_error("mesh flit sent before any request");
    if (axi_req_o.ar_valid || axi_req_o.aw_valid || axi_req_o.w_valid)
      tb_error("AXI request before any request");
  endfunction

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) tb_error($sformatf("check failed: %s", what));
  endfunction

  task automatic finish_test();
    finished = 1'b1;
    if (model.landings_placed > 0)
      tb_info($sformatf("model: %0d fill and snoop-data placements, %0d passes shown again",
                        model.landings_placed, model.passes_again));
    if (tb_errors == 0 && checks == 0 && model.grants_checked == 0)
      tb_error("the test checked nothing");
    if (tb_errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %s", test_name, tb_first_error);
      $fatal(1, "test failed");
    end
  endtask

  task automatic fail_now(string reason);
    tb_error(reason);
    finish_test();
  endtask

  task automatic tick(int unsigned count);
    repeat (count) @(negedge clk_i);
  endtask

  // Reset the block and every model, as the mesh stop and memory are reset with it
  task automatic reset_dut(int unsigned cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    reset_seen = 1'b1;
    mesh.reset();
    memory.reset();
    apb.reset();
    foreach (cores[index]) cores[index].reset();
    model.after_reset(memory.mem);
    traffic_on = 1'b0;
    tick(cycles);
    rst_ni = 1'b1;
  endtask

  // Credits arrive only after the initialization sweep
  task automatic wait_ready(output longint unsigned ready_cycle);
    longint unsigned start;
    start = tb_cycle;
    while (!mesh.in_credits_full()) begin
      tick(1);
      if (tb_cycle - start > 20000)
        fail_now($sformatf(
                 "link credits not handed out within 20000 cycles of reset (%0d %0d %0d)",
                 mesh.req_credits,
                 mesh.rsp_credits,
                 mesh.din_credits
                 ));
    end
    ready_cycle = tb_cycle - start;
    tb_info($sformatf("block ready %0d cycles after reset", ready_cycle));
    expect_true(mesh.first_credit - start >= SpecSweep, $sformatf(
                "no credit before the %0d-cycle sweep (first after %0d)",
                SpecSweep,
                mesh.first_credit - start
                ));
  endtask

  task automatic wait_idle(int unsigned limit);
    longint unsigned start;
    start = tb_cycle;
    while (!(mesh.idle() && memory.idle())) begin
      tick(1);
      if (tb_cycle - start > 64'(limit)) begin
        foreach (cores[index]) begin
          foreach (cores[index].txns[number])
          tb_info($sformatf(
                  "core %0d txn %0d %s %s still open",
                  index,
                  number,
                  req_str(
                      cores[index].txns[number].op
                  ),
                  addr_str(
                      cores[index].txns[number].addr
                  )
                  ));
        end
        fail_now($sformatf("traffic did not drain within %0d cycles", limit));
      end
    end
  endtask

  `include "rl_tb_traffic.svh"
  `include "rl_tb_monitors.svh"
  `include "rl_tb_backdoor.svh"

  // Keep the tests and the driver in a class, because Verilator compiles each method on its
  // own, while module tasks are inlined into their callers and would make one vast coroutine
  class rl_tb_suite;
    `include "rl_tb_hv.svh"
    `include "rl_tb_tests.svh"
    `include "rl_tb_protocol.svh"
    `include "rl_tb_tests_migration.svh"
    `include "rl_tb_tests_domain.svh"
    `include "rl_tb_tests_hypervisor.svh"
    `include "rl_tb_tests_limits.svh"
    `include "rl_tb_tests_cover.svh"
    `include "rl_tb_tests_fill.svh"
    `include "rl_tb_tests_trackers.svh"
    `include "rl_tb_tests_same_set.svh"
    `include "rl_tb_tests_hold.svh"
    `include "rl_tb_tests_queue.svh"
    `include "rl_tb_tests_stream.svh"
    `include "rl_tb_tests_faults.svh"
    `include "rl_tb_tests_recheck.svh"
    `include "rl_tb_tests_push.svh"
  endclass

  rl_tb_suite suite;

  // Reset starts high, so that its first fall resets the block asynchronously
  initial begin
    rst_ni = 1'b1;
    req_valid_i = 1'b0;
    req_flit_i = '0;
    rsp_valid_i = 1'b0;
    rsp_flit_i = '0;
    din_valid_i = 1'b0;
    din_flit_i = '0;
    snp_credit_i = 1'b0;
    cmp_credit_i = 1'b0;
    dout_credit_i = 1'b0;
    axi_rsp_i = '0;
    apb_req_i = '0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke_read_miss";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("VERBOSE=%d", tb_verbose)) tb_verbose = 0;
    watchdog_limit = 200000;
    request_limit = 5000;

    model = new();
    mesh = new(model, seed);
    memory = new(model, seed);
    apb = new();
    traffic_rng = new(seed * 977 + 3);
    for (int core = 0; core < NumCores; core++) begin
      rl_tb_core l2;
      l2 = new(core, domain_id_t'(1), model, seed);
      cores.push_back(l2);
      model.cores.push_back(l2);
      mesh.cores.push_back(l2);
    end
    env_ready = 1'b1;
    #1 rst_ni = 1'b0;
    reset_seen = 1'b1;

    tb_info($sformatf("test %s, %s build, seed %0d", test_name, BuildName, seed));
    suite = new();
    suite.run_test();
    finish_test();
  end
endmodule
