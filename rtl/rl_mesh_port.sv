// Mesh port

module rl_mesh_port
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    parameter type req_flit_t = mesh_req_t,
    parameter type snp_flit_t = mesh_snp_t,
    parameter type cmp_flit_t = mesh_cmp_out_t,
    parameter type rsp_flit_t = mesh_cmp_in_t,
    parameter type din_flit_t = mesh_dat_in_t,
    parameter type dout_flit_t = mesh_dat_out_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Request link
    input  logic      req_valid_i,
    input  req_flit_t req_flit_i,
    output logic      req_credit_o,

    // Snoop link
    output logic      snp_valid_o,
    output snp_flit_t snp_flit_o,
    input  logic      snp_credit_i,

    // Outbound completion link
    output logic      cmp_valid_o,
    output cmp_flit_t cmp_flit_o,
    input  logic      cmp_credit_i,

    // Inbound completion link
    input  logic      rsp_valid_i,
    input  rsp_flit_t rsp_flit_i,
    output logic      rsp_credit_o,

    // Inbound data link
    input  logic      din_valid_i,
    input  din_flit_t din_flit_i,
    output logic      din_credit_o,

    // Outbound data link
    output logic       dout_valid_o,
    output dout_flit_t dout_flit_o,
    input  logic       dout_credit_i,

    // Requests to the home
    output logic      req_valid_o,
    output mesh_req_t req_o,
    input  logic      req_free_i,

    // Snoops from the home and the back-invalidation buffer
    input  logic      home_snp_valid_i,
    output logic      home_snp_ready_o,
    input  mesh_snp_t home_snp_i,
    input  logic      binv_snp_valid_i,
    output logic      binv_snp_ready_o,
    input  mesh_snp_t binv_snp_i,

    // Completions from the home
    input  logic          cmp_valid_i,
    output logic          cmp_ready_o,
    input  mesh_cmp_out_t cmp_i,
    output logic          cmp_sent_o,
    output home_id_t      cmp_sent_id_o,

    // Responses to the home and the back-invalidation buffer
    output logic         home_rsp_valid_o,
    input  logic         home_rsp_ready_i,
    output logic         binv_rsp_valid_o,
    input  logic         binv_rsp_ready_i,
    output mesh_cmp_in_t rsp_o,

    // Inbound data beats, stored by their owner in the cycle shown
    output logic         din_valid_o,
    output mesh_dat_in_t din_o,

    // Data-out bookings and lines
    input  logic       book_i,
    output logic       can_book_o,
    input  logic       unbook_i,
    input  logic       dout_valid_i,
    input  dout_line_t dout_i,
    input  logic       fwd_valid_i,
    output logic       fwd_ready_o,
    input  dout_line_t fwd_i
);

  // Credit counts and queue depths
  localparam int unsigned ReqCredits = Cfg.ReqQueueDepth;
  localparam int unsigned RspCredits = 8;
  localparam int unsigned DinCredits = 4;
  localparam int unsigned MaxOutCredits = (1 << MeshCreditWidth) - 1;
  localparam int unsigned OutQueueDepth = 2;

  // A booking made at P0 holds the link cycles 9 and 10 ahead, and its release at P4 frees the
  // cycles 5 and 6 ahead. Bit k of the booking vector is the link cycle k ahead of this one.
  localparam int unsigned BookFirst = ReadHitLatency;
  localparam int unsigned ReleaseFirst = ReadHitLatency - 4;

  typedef logic [MeshCreditWidth-1:0] credit_count_t;

  localparam credit_count_t LineCredits = credit_count_t'(2);
  localparam credit_count_t TwoLineCredits = credit_count_t'(4);

  // ---------------------------------------------------------------------------
  // Request link
  // ---------------------------------------------------------------------------

  logic      req_valid;
  mesh_req_t req;

  // Register each request on its way to the home's queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid <= 1'b0;
      req       <= '0;
    end else begin
      req_valid <= req_valid_i;
      if (req_valid_i) begin
        req.op     <= req_flit_i.op;
        req.addr   <= req_flit_i.addr;
        req.domain <= req_flit_i.domain;
        req.core   <= req_flit_i.core;
        req.txn    <= req_flit_i.txn;
      end
    end
  end

  assign req_valid_o = req_valid;
  assign req_o       = req;

  // Return a credit for each request that leaves the home's queue
  rl_credit_rx #(
      .Credits(ReqCredits)
  ) u_req_credits (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ready_i (init_done_i),
      .free_i  (req_free_i),
      .credit_o(req_credit_o)
  );

  // ---------------------------------------------------------------------------
  // Snoop link
  // ---------------------------------------------------------------------------

  logic      snp_queue_ready;
  logic      home_snp_grant;
  logic      binv_snp_grant;
  logic      prefer_binv;
  snp_flit_t snp_flit;

  // Alternate between the home and the back-invalidation buffer when both wait
  assign home_snp_grant   = home_snp_valid_i && (!binv_snp_valid_i || !prefer_binv);
  assign binv_snp_grant   = binv_snp_valid_i && (!home_snp_valid_i || prefer_binv);
  assign home_snp_ready_o = home_snp_grant && snp_queue_ready;
  assign binv_snp_ready_o = binv_snp_grant && snp_queue_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_binv <= 1'b0;
    end else if (snp_queue_ready && home_snp_valid_i && binv_snp_valid_i) begin
      prefer_binv <= !prefer_binv;
    end
  end

  // Form the snoop flit
  always_comb begin
    snp_flit         = '0;
    snp_flit.op      = binv_snp_grant ? binv_snp_i.op : home_snp_i.op;
    snp_flit.addr    = binv_snp_grant ? binv_snp_i.addr : home_snp_i.addr;
    snp_flit.core    = binv_snp_grant ? binv_snp_i.core : home_snp_i.core;
    snp_flit.home_id = binv_snp_grant ? binv_snp_i.home_id : home_snp_i.home_id;
  end

  rl_link_tx #(
      .T         (snp_flit_t),
      .Depth     (OutQueueDepth),
      .MaxCredits(MaxOutCredits)
  ) u_snp_link (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (home_snp_grant || binv_snp_grant),
      .ready_o      (snp_queue_ready),
      .flit_i       (snp_flit),
      .link_valid_o (snp_valid_o),
      .link_flit_o  (snp_flit_o),
      .link_credit_i(snp_credit_i)
  );

  // ---------------------------------------------------------------------------
  // Outbound completion link
  // ---------------------------------------------------------------------------

  cmp_flit_t cmp_flit;

  // Form the completion flit
  always_comb begin
    cmp_flit         = '0;
    cmp_flit.op      = cmp_i.op;
    cmp_flit.core    = cmp_i.core;
    cmp_flit.txn     = cmp_i.txn;
    cmp_flit.state   = cmp_i.state;
    cmp_flit.home_id = cmp_i.home_id;
  end

  rl_link_tx #(
      .T         (cmp_flit_t),
      .Depth     (OutQueueDepth),
      .MaxCredits(MaxOutCredits)
  ) u_cmp_link (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (cmp_valid_i),
      .ready_o      (cmp_ready_o),
      .flit_i       (cmp_flit),
      .link_valid_o (cmp_valid_o),
      .link_flit_o  (cmp_flit_o),
      .link_credit_i(cmp_credit_i)
  );

  // Name the tracker whose completion is on the link, from the link's flops
  assign cmp_sent_o    = cmp_valid_o;
  assign cmp_sent_id_o = home_id_t'(cmp_flit_o.home_id);

  // ---------------------------------------------------------------------------
  // Inbound completion link
  // ---------------------------------------------------------------------------

  localparam int unsigned RspCountWidth = $clog2(RspCredits + 1);

  mesh_cmp_in_t                     rsp_in;
  mesh_cmp_in_t                     rsp_head;
  logic                             rsp_full;
  logic                             rsp_empty;
  logic                             rsp_to_binv;
  logic                             rsp_pop;

  // Unused queue count
  // verilator lint_off UNUSEDSIGNAL
  logic         [RspCountWidth-1:0] rsp_count;
  // verilator lint_on UNUSEDSIGNAL

  // Decode the flit
  always_comb begin
    rsp_in             = '0;
    rsp_in.op          = rsp_flit_i.op;
    rsp_in.core        = rsp_flit_i.core;
    rsp_in.home_id     = rsp_flit_i.home_id;
    rsp_in.keep_shared = rsp_flit_i.keep_shared;
  end

  // Queue one entry a credit
  rl_fifo #(
      .Depth(RspCredits),
      .T    (mesh_cmp_in_t)
  ) u_rsp_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rsp_valid_i),
      .data_i (rsp_in),
      .pop_i  (rsp_pop),
      .data_o (rsp_head),
      .full_o (rsp_full),
      .empty_o(rsp_empty),
      .count_o(rsp_count)
  );

  // Split on the back-invalidation bit of home_id
  assign rsp_to_binv = rsp_head.home_id[HomeIdBinvBit];
  assign home_rsp_valid_o = !rsp_empty && !rsp_to_binv;
  assign binv_rsp_valid_o = !rsp_empty && rsp_to_binv;
  assign rsp_o = rsp_head;
  assign rsp_pop = (home_rsp_valid_o && home_rsp_ready_i) || (binv_rsp_valid_o && binv_rsp_ready_i);

  // Return a credit for each flit consumed
  rl_credit_rx #(
      .Credits(RspCredits)
  ) u_rsp_credits (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ready_i (init_done_i),
      .free_i  (rsp_pop),
      .credit_o(rsp_credit_o)
  );

  // ---------------------------------------------------------------------------
  // Inbound data link
  // ---------------------------------------------------------------------------

  logic         din_valid;
  mesh_dat_in_t din;

  // Register each beat, its owner stores it in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      din_valid <= 1'b0;
      din       <= '0;
    end else begin
      din_valid <= din_valid_i;
      if (din_valid_i) begin
        din.home_id <= din_flit_i.home_id;
        din.core    <= din_flit_i.core;
        din.beat    <= din_flit_i.beat;
        din.data    <= din_flit_i.data;
      end
    end
  end

  assign din_valid_o = din_valid;
  assign din_o       = din;

  // Return a credit as each beat arrives. The beat register is free again a cycle later,
  // because its owner always stores it then, so the credit leaves 2 cycles after the beat.
  rl_credit_rx #(
      .Credits(DinCredits)
  ) u_din_credits (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .ready_i (init_done_i),
      .free_i  (din_valid_i),
      .credit_o(din_credit_o)
  );

  // ---------------------------------------------------------------------------
  // Outbound data link
  // ---------------------------------------------------------------------------

  credit_count_t               dout_credits;
  credit_count_t               dout_reserved;
  credit_count_t               dout_unreserved;
  logic          [BookFirst:0] booked;
  logic          [BookFirst:0] booked_next;
  logic                        fwd_start;
  logic                        line_start;
  logic                        second_beat_pending;
  dout_flit_t                  second_beat;
  logic                        dout_valid;
  dout_flit_t                  dout_flit;

  // Form one beat of a line
  function automatic dout_flit_t make_beat(dout_line_t line, logic beat);
    dout_flit_t flit;
    flit         = '0;
    flit.core    = line.core;
    flit.txn     = line.txn;
    flit.state   = line.state;
    flit.home_id = line.home_id;
    flit.beat    = beat;
    flit.poison  = line.poison;
    flit.data    = beat ? line.data[BeatWidth+:BeatWidth] : line.data[BeatWidth-1:0];
    return flit;
  endfunction

  // The booking comes late from the issue arbiter, so it is counted a cycle later. The home
  // never books in two adjacent cycles, and the forward start adds it back from a register.
  logic          book_q;
  credit_count_t reserved_total;

  assign reserved_total = dout_reserved + (book_q ? LineCredits : '0);
  assign dout_unreserved = dout_credits - reserved_total;

  // Start a forwarded line only into two free link cycles with two free credits
  assign fwd_start = fwd_valid_i && !dout_valid_i && !second_beat_pending && !booked[1] &&
      !booked[2] && (dout_unreserved >= LineCredits);
  assign fwd_ready_o = fwd_start;
  assign line_start = dout_valid_i || fwd_start;

  // A waiting forwarded line needs two free link cycles that no later booking can take. A
  // booking made now holds the cycles 9 and 10 ahead, so a free pair up to 8 ahead is safe.
  // Beat 1 of a line in progress is left out of the search. After a booked line the cycle just
  // ahead is booked, and the home offers no forward in the cycle after one starts.
  logic fwd_gap;

  always_comb begin
    fwd_gap = 1'b0;
    for (int unsigned k = 1; k + 1 < BookFirst; k++) begin
      if (!booked[k] && !booked[k+1]) fwd_gap = 1'b1;
    end
  end

  // Offer a booking only while two credits stay free for a waiting forward, and only once a
  // safe gap for it lies ahead
  assign can_book_o = fwd_valid_i ? (dout_unreserved >= TwoLineCredits) && fwd_gap :
      (dout_unreserved >= LineCredits);

  // Shift the link-cycle bookings, add the new one and drop a released one
  always_comb begin
    booked_next = booked >> 1;
    if (book_i) begin
      booked_next[BookFirst-1] = 1'b1;
      booked_next[BookFirst]   = 1'b1;
    end
    if (unbook_i) begin
      booked_next[ReleaseFirst-1] = 1'b0;
      booked_next[ReleaseFirst]   = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      booked <= '0;
    end else begin
      booked <= booked_next;
    end
  end

  // Count held and reserved credits, a line takes both of its credits as it starts. The release
  // at P4 also comes late, so it only selects between two differences.
  credit_count_t reserved_kept;
  credit_count_t reserved_released;

  assign reserved_kept = reserved_total - (dout_valid_i ? LineCredits : '0);
  assign reserved_released = reserved_kept - LineCredits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dout_credits  <= '0;
      dout_reserved <= '0;
      book_q        <= 1'b0;
    end else begin
      dout_credits <= dout_credits + credit_count_t'(dout_credit_i) -
          (line_start ? LineCredits : '0);
      dout_reserved <= unbook_i ? reserved_released : reserved_kept;
      book_q <= book_i;
    end
  end

  // Send beat 0 of a booked line, beat 1 of the line in progress, or beat 0 of a forwarded line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dout_valid          <= 1'b0;
      dout_flit           <= '0;
      second_beat_pending <= 1'b0;
      second_beat         <= '0;
    end else begin
      dout_valid          <= line_start || second_beat_pending;
      second_beat_pending <= line_start;
      if (dout_valid_i) begin
        dout_flit   <= make_beat(dout_i, 1'b0);
        second_beat <= make_beat(dout_i, 1'b1);
      end else if (second_beat_pending) begin
        dout_flit <= second_beat;
      end else if (fwd_start) begin
        dout_flit   <= make_beat(fwd_i, 1'b0);
        second_beat <= make_beat(fwd_i, 1'b1);
      end
    end
  end

  assign dout_valid_o = dout_valid;
  assign dout_flit_o  = dout_flit;

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Count the credits that the mesh stop holds on each inbound link
  int req_sender_credits;
  int rsp_sender_credits;
  int din_sender_credits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_sender_credits <= 0;
      rsp_sender_credits <= 0;
      din_sender_credits <= 0;
    end else begin
      req_sender_credits <= req_sender_credits + int'(req_credit_o) - int'(req_valid_i);
      rsp_sender_credits <= rsp_sender_credits + int'(rsp_credit_o) - int'(rsp_valid_i);
      din_sender_credits <= din_sender_credits + int'(din_credit_o) - int'(din_valid_i);
    end
  end

  // Inbound flits only with a credit
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> req_sender_credits > 0)
  else $error("rl_mesh_port: request without a credit");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> rsp_sender_credits > 0)
  else $error("rl_mesh_port: completion without a credit");
  assert property (@(posedge clk_i) disable iff (!rst_ni) din_valid_i |-> din_sender_credits > 0)
  else $error("rl_mesh_port: data beat without a credit");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> !rsp_full)
  else $error("rl_mesh_port: completion queue overflow");

  // No credit or valid output in reset or before initialization ends. The check starts one edge
  // into reset, because the flops may hold unknowns until reset reaches them.
  assert property (@(posedge clk_i)
                   !rst_ni ##1 !rst_ni |-> !req_credit_o && !rsp_credit_o && !din_credit_o)
  else $error("rl_mesh_port: credit in reset");
  assert property (@(posedge clk_i)
                   !rst_ni ##1 !rst_ni |-> !snp_valid_o && !cmp_valid_o && !dout_valid_o && !req_valid_o)
  else $error("rl_mesh_port: valid in reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (req_credit_o || rsp_credit_o || din_credit_o) |-> $past(
      init_done_i
  ))
  else $error("rl_mesh_port: credit before initialization ended");

  // Internal handshakes hold their offers
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   home_snp_valid_i && !home_snp_ready_o |=> home_snp_valid_i && $stable(
      home_snp_i
  ))
  else $error("rl_mesh_port: home snoop dropped or changed");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   binv_snp_valid_i && !binv_snp_ready_o |=> binv_snp_valid_i && $stable(
      binv_snp_i
  ))
  else $error("rl_mesh_port: back-invalidation snoop dropped or changed");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fwd_valid_i && !fwd_ready_o |=> fwd_valid_i && $stable(
      fwd_i
  ))
  else $error("rl_mesh_port: forwarded line dropped or changed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) home_snp_ready_o |-> !binv_snp_ready_o)
  else $error("rl_mesh_port: both snoop sources taken");

  // Completions carry M for a dataless grant and I otherwise
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmp_valid_i |-> cmp_i.state == ((cmp_i.op == CmpGrant) ? MesiM : MesiI))
  else $error("rl_mesh_port: completion with state %0d for opcode %0d", cmp_i.state, cmp_i.op);

  // Data lines grant S, E or M
  assert property (@(posedge clk_i) disable iff (!rst_ni) dout_valid_i |-> dout_i.state != MesiI)
  else $error("rl_mesh_port: booked line granted I");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_valid_i |-> fwd_i.state != MesiI)
  else $error("rl_mesh_port: forwarded line granted I");

  // Bookings come from the home only when offered and never in adjacent cycles
  assert property (@(posedge clk_i) disable iff (!rst_ni) book_i |-> can_book_o)
  else $error("rl_mesh_port: booking that was not offered");
  assert property (@(posedge clk_i) disable iff (!rst_ni) book_i |=> !book_i)
  else $error("rl_mesh_port: bookings in adjacent cycles");

  // A release or a line matches a booking
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   unbook_i |-> booked[ReleaseFirst] && booked[ReleaseFirst+1])
  else $error("rl_mesh_port: release without a booking");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dout_valid_i |-> booked[1] && booked[2])
  else $error("rl_mesh_port: line at P8 without a booking");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dout_valid_i |-> !second_beat_pending)
  else $error("rl_mesh_port: booked line meets a second beat");

  // The gap search relies on no forward offer in the cycle after a forward starts
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_start |=> !fwd_valid_i)
  else $error("rl_mesh_port: forwarded line offered in the cycle after one started");

  // A forwarded line starts within FwdWaitMax cycles once two credits are unreserved, because
  // a booking offered before the line came holds link cycles at most BookFirst ahead
  localparam int unsigned FwdWaitMax = BookFirst;

  int unsigned fwd_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_wait <= 0;
    end else if (fwd_valid_i && !fwd_start && (dout_unreserved >= LineCredits)) begin
      fwd_wait <= fwd_wait + 1;
    end else begin
      fwd_wait <= 0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fwd_valid_i && fwd_wait >= FwdWaitMax |-> fwd_start)
  else $error("rl_mesh_port: forwarded line waited %0d cycles with credits", fwd_wait);

  // A booked line arrives exactly at P8 unless released at P4
  assert property (@(posedge clk_i) disable iff (!rst_ni) book_i ##4 !unbook_i |-> ##4 dout_valid_i)
  else $error("rl_mesh_port: booked line missing at P8");

  // Credits stay in range and cover every reservation
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_total <= dout_credits)
  else $error("rl_mesh_port: %0d credits reserved, %0d held", reserved_total, dout_credits);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dout_credit_i |-> int'(dout_credits) < MaxOutCredits || line_start)
  else $error("rl_mesh_port: data-out credits over %0d", MaxOutCredits);

  // The two beats of a line leave in consecutive cycles, beat 0 first
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dout_valid_o && !dout_flit_o.beat |=> dout_valid_o && dout_flit_o.beat)
  else $error("rl_mesh_port: beat 1 not after beat 0");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dout_valid_o && dout_flit_o.beat |-> $past(
      dout_valid_o && !dout_flit_o.beat
  ))
  else $error("rl_mesh_port: beat 1 without beat 0");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
