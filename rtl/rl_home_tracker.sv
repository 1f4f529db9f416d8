// Home transaction tracker

module rl_home_tracker
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    parameter int unsigned Index = 0,
    localparam int unsigned CoreBits = core_width(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    // Allocation from the request queue
    input  logic       alloc_i,
    input  mesh_req_t  req_i,
    output logic       active_o,
    output logic       holds_line_o,
    output line_addr_t addr_o,
    output domain_id_t domain_o,

    // Back-invalidation order check
    output logic check_req_o,
    input  logic check_gnt_i,
    input  logic check_hit_i,
    input  logic binv_freed_i,

    // Registered migration push of a back-invalidation entry
    input logic       mig_push_valid_i,
    input line_addr_t mig_push_addr_i,

    // Pipeline passes
    output logic                            issue_req_o,
    output logic     [IssueFreshCopies-1:0] issue_fresh_o,
    output pipe_op_t                        issue_op_o,
    input  logic                            issue_gnt_i,

    // Only the status, grant, data actions and filter sharers of a result are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic         result_valid_i,
    input pipe_result_t result_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Wakes
    input logic commit_i,
    input logic space_freed_i,
    input logic wq_done_i,

    // Snoops
    output logic     snp_req_o,
    output snp_op_e  snp_op_o,
    output core_id_t snp_core_o,
    input  logic     snp_gnt_i,

    // Responses and data beats, already routed by home_id
    input logic         rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input mesh_cmp_in_t rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         din_valid_i,
    input logic         mem_beat_valid_i,
    input logic         mem_beat_error_i,

    // Memory read
    output logic rd_req_o,
    input  logic rd_gnt_i,

    // Completion out
    output logic    cmp_req_o,
    output cmp_op_e cmp_op_o,
    output mesi_e   cmp_state_o,
    input  logic    cmp_gnt_i,
    input  logic    cmp_sent_i,

    // Line out of the line buffer, to the requester or to memory
    output logic  out_req_o,
    output logic  out_to_memory_o,
    output logic  out_from_memory_o,
    output mesi_e out_state_o,
    output logic  out_poison_o,
    input  logic  out_done_i,

    // Retire
    output logic retire_req_o,
    input  logic retire_gnt_i
);

  typedef enum logic [3:0] {
    PhaseIdle,
    PhaseCheck,
    PhaseBinvWait,
    PhaseIssue,
    PhasePass,
    PhaseSleep,
    PhaseSnoop,
    PhaseMemory,
    PhasePull,
    PhaseOutput,
    PhaseComplete,
    PhaseSent,
    PhaseAck,
    PhaseRetire
  } phase_e;

  // Step after a line out or a completion
  typedef enum logic [1:0] {
    NextAck,
    NextIssue,
    NextPull,
    NextRetire
  } next_e;

  phase_e            phase;
  next_e             next;
  mesh_req_t         request;
  pipe_kind_e        pass_kind;
  logic              books_data_q;
  logic              books_room_q;
  logic              pass_first;
  logic              snoop_done;
  mesi_e             grant;
  logic              poison;
  logic              from_memory;
  logic              to_memory;
  cmp_op_e           cmp_op;
  logic              sleep_on_commit;
  logic              seen_commit;
  logic              seen_space;
  logic              ack_seen;
  logic              wq_wait;
  snp_op_e           snoop_op;
  sharers_t          snoop_todo;
  sharers_t          snoop_wait;
  logic              snoop_offer;
  logic              snoop_sent;
  logic              snoop_data;
  logic              rd_issued;
  logic              settled;
  logic        [1:0] beats;

  // ---------------------------------------------------------------------------
  // Decoded inputs
  // ---------------------------------------------------------------------------

  sharers_t          requester;
  sharers_t          snoop_next;
  core_id_t          snoop_core;
  sharers_t          responder;
  res_status_e       status;
  logic              queued_write;
  logic              result_here;
  logic              rsp_here;
  logic              beat_here;
  logic              snoop_finished;
  logic              pulled;

  assign requester = sharers_t'(1) << request.core[CoreBits-1:0];
  assign responder = sharers_t'(1) << rsp_i.core[CoreBits-1:0];
  assign status = result_i.action.status;
  assign queued_write = result_i.action.data_write &&
      (result_i.action.data_read_core || result_i.action.victim_wb);
  assign result_here = result_valid_i && (phase == PhasePass);
  assign rsp_here = rsp_valid_i && (phase != PhaseIdle);
  assign beat_here = din_valid_i || mem_beat_valid_i;

  // A write-back tracker gets no data beat but its two pulled ones
  assign pulled = (pass_kind == PopWriteback) && (beats == 2'd2);

  // Pick the lowest core still to snoop
  assign snoop_next = snoop_todo & (~snoop_todo + 1'b1);

  // Offer snoops from a register and take the grant a cycle late, so that neither the offer nor
  // the grant's fan-out sits on the snoop arbiter's path. The offer drops for the cycle after a
  // grant, while the lowest core is still in the list, and comes back only for a further core.
  logic snoop_more;

  assign snoop_more = (snoop_todo & ~snoop_next) != '0;

  always_comb begin
    snoop_core = '0;
    for (int core = 0; core < Cfg.NumCores; core++) begin
      if (snoop_next[core]) begin
        snoop_core = core_id_t'(core);
      end
    end
  end

  // A first pass changed nothing, so its replay checks for a back-invalidation of the line
  // again. A migration may have displaced the line's filter entry while the pass slept.
  phase_e replay_phase;

  assign replay_phase = pass_first ? PhaseCheck : PhaseIssue;

  assign snoop_finished = (snoop_todo == '0) && (snoop_wait == '0) &&
      (!snoop_data || beats == 2'd2);

  // ---------------------------------------------------------------------------
  // Migration entry made behind the order check
  // ---------------------------------------------------------------------------

  // Flag a migration push of the line from the cycle after a passed check until the first pass
  // issues. The check counts a push of its own cycle, and the push data comes registered, so the
  // flag covers pushes up to the second cycle before the grant. A later push cannot send before
  // the pass is in flight, which holds its line. The flag drops outside those phases, so it is
  // clear whenever a pass other than a first pass after a passed check asks to issue. It stays
  // set while its pass is in flight, because that pass will be turned back and need not hold
  // the line against an entry that may already be sending.
  logic recheck;
  logic recheck_armed;

  assign recheck_armed = !settled &&
      (phase inside {PhaseIssue, PhaseComplete, PhaseSent, PhasePull});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recheck <= 1'b0;
    end else if (recheck_armed) begin
      if (mig_push_valid_i && mig_push_addr_i == request.addr &&
          !(phase == PhaseIssue && issue_gnt_i)) begin
        recheck <= 1'b1;
      end
    end else if (phase != PhasePass || result_here) begin
      recheck <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue request flags
  // ---------------------------------------------------------------------------

  // Register the decode of the issue phase, so that the arbiter's request and fresh terms start
  // at flops. Every move into PhaseIssue in the phase sequence below must be listed here, and
  // an assertion compares the flags with the phase in every cycle. Only the stay term reads the
  // grant.
  logic enter_issue;
  logic asking_next;

  always_comb begin
    unique case (phase)
      PhaseCheck: begin
        enter_issue = check_gnt_i && !check_hit_i && !(pass_kind == PopWriteback && !pulled);
      end
      PhasePass: begin
        enter_issue = 1'b0;
        if (result_here) begin
          unique case (status)
            ResClosed: enter_issue = !pass_first && (seen_commit || commit_i);
            ResNoWay, ResNoBuffer: enter_issue = !pass_first && (seen_space || space_freed_i);
            ResSfPending: enter_issue = 1'b1;
            default: enter_issue = 1'b0;
          endcase
        end
      end
      PhaseSleep: begin
        enter_issue = !pass_first && (sleep_on_commit ? commit_i : space_freed_i);
      end
      PhaseSnoop: begin
        enter_issue = snoop_finished && !snoop_data;
      end
      PhasePull: begin
        enter_issue = pulled;
      end
      PhaseOutput: begin
        enter_issue = out_done_i && (next == NextIssue) && !(pass_kind == PopFill && poison);
      end
      default: begin
        enter_issue = 1'b0;
      end
    endcase
  end

  // Keep a copy of the request flag for the arbiter and one for the stay term, and four copies
  // of the fresh flag, which the arbiter spreads over the age matrix. The keep attribute stops
  // synthesis from joining the equal registers again.
  localparam int unsigned AskCopies = 2;
  localparam int unsigned FreshCopies = IssueFreshCopies;

  (* keep *)logic [  AskCopies-1:0] asking_q;
  (* keep *)logic [FreshCopies-1:0] entered_q;

  assign asking_next = enter_issue || (asking_q[0] && !issue_gnt_i);

  // A granted pass leaves the issue phase, so a pass that enters it is always fresh
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asking_q  <= '0;
      entered_q <= '0;
    end else begin
      asking_q  <= {AskCopies{asking_next}};
      entered_q <= {FreshCopies{enter_issue}};
    end
  end

  // Load the booking flags of the pass with its kind, so that the arbiter's pass sets start at
  // flops too. An assertion compares them with the kind in every cycle.
  function automatic logic books_data_of(pipe_kind_e kind);
    return (kind == PopRead) || (kind == PopUpgrade);
  endfunction

  pipe_kind_e first_kind;

  assign first_kind = (req_i.op == ReqUpgrade) ? PopUpgrade
      : ((req_i.op == ReqWriteback) ? PopWriteback : PopRead);

  // ---------------------------------------------------------------------------
  // Phase sequence
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase           <= PhaseIdle;
      next            <= NextAck;
      request         <= '0;
      pass_kind       <= PopNone;
      books_data_q    <= 1'b0;
      books_room_q    <= 1'b0;
      pass_first      <= 1'b0;
      snoop_done      <= 1'b0;
      grant           <= MesiI;
      poison          <= 1'b0;
      from_memory     <= 1'b0;
      to_memory       <= 1'b0;
      cmp_op          <= CmpGrant;
      sleep_on_commit <= 1'b0;
      seen_commit     <= 1'b0;
      seen_space      <= 1'b0;
      ack_seen        <= 1'b0;
      wq_wait         <= 1'b0;
      snoop_op        <= SnpShared;
      snoop_todo      <= '0;
      snoop_wait      <= '0;
      snoop_offer     <= 1'b0;
      snoop_sent      <= 1'b0;
      snoop_data      <= 1'b0;
      rd_issued       <= 1'b0;
      settled         <= 1'b0;
      beats           <= '0;
    end else begin

      // Collect CompAck, snoop responses and data beats in any phase
      if (rsp_here) begin
        if (rsp_i.op == RspCompAck) begin
          ack_seen <= 1'b1;
        end else begin
          snoop_wait <= snoop_wait & ~responder;
          if (rsp_i.op == RspData) begin
            snoop_data <= 1'b1;
          end
        end
      end
      if (beat_here && beats != 2'd2) begin
        beats <= beats + 1'b1;
      end
      if (mem_beat_valid_i && mem_beat_error_i) begin
        poison <= 1'b1;
      end
      if (wq_done_i) begin
        wq_wait <= 1'b0;
      end

      // Note the snoop grant for the next cycle
      snoop_sent <= snp_gnt_i;

      unique case (phase)
        // Load the request and clear the fields in every idle cycle, so that the allocation,
        // which settles late, moves only the phase
        PhaseIdle: begin
          if (alloc_i) begin
            phase <= PhaseCheck;
          end
          request <= req_i;
          pass_first <= 1'b1;
          settled <= 1'b0;
          snoop_done <= 1'b0;
          grant <= MesiI;
          poison <= 1'b0;
          from_memory <= 1'b0;
          to_memory <= 1'b0;
          ack_seen <= 1'b0;
          wq_wait <= 1'b0;
          snoop_todo <= '0;
          snoop_wait <= '0;
          snoop_offer <= 1'b0;
          snoop_data <= 1'b0;
          beats <= '0;
          pass_kind <= first_kind;
          books_data_q <= books_data_of(first_kind);
          books_room_q <= pass_books_room(first_kind, req_i.op);
        end

        // Wait behind a back-invalidation of the same line, then pull a write-back once
        PhaseCheck: begin
          if (check_gnt_i) begin
            if (check_hit_i) begin
              phase <= PhaseBinvWait;
            end else if (pass_kind == PopWriteback && !pulled) begin
              phase  <= PhaseComplete;
              cmp_op <= CmpWbPull;
              next   <= NextPull;
            end else begin
              phase <= PhaseIssue;
            end
          end
        end

        PhaseBinvWait: begin
          if (binv_freed_i) begin
            phase <= PhaseCheck;
          end
        end

        PhaseIssue: begin
          if (issue_gnt_i) begin
            phase       <= PhasePass;
            seen_commit <= 1'b0;
            seen_space  <= 1'b0;
          end
        end

        PhasePass: begin
          if (commit_i) begin
            seen_commit <= 1'b1;
          end
          if (space_freed_i) begin
            seen_space <= 1'b1;
          end
          if (result_here) begin
            if (queued_write) begin
              wq_wait <= 1'b1;
            end
            if (!res_turned_back(status)) begin
              settled <= 1'b1;
            end
            unique case (status)
              // Replays sleep on their cause, unless it cleared while the pass was in flight
              ResClosed: begin
                if (seen_commit || commit_i) begin
                  phase <= replay_phase;
                end else begin
                  phase           <= PhaseSleep;
                  sleep_on_commit <= 1'b1;
                end
              end
              ResNoWay, ResNoBuffer: begin
                if (seen_space || space_freed_i) begin
                  phase <= replay_phase;
                end else begin
                  phase           <= PhaseSleep;
                  sleep_on_commit <= 1'b0;
                end
              end

              // Check again, and wait behind the entry made after the first check
              ResRecheck: begin
                phase <= PhaseCheck;
              end

              ResSnoop: begin
                phase       <= PhaseSnoop;
                snoop_op    <= (request.op == ReqRdShared) ? SnpShared : SnpInv;
                snoop_todo  <= result_i.lookup.sf_hit_sharers & ~requester;
                snoop_offer <= (result_i.lookup.sf_hit_sharers & ~requester) != '0;
                snoop_wait  <= '0;
                snoop_data  <= 1'b0;
                beats       <= '0;
              end

              // A stale write-back drops its line, a stale fill went to the requester only
              ResStale: begin
                if (pass_kind == PopWriteback) begin
                  phase  <= PhaseComplete;
                  cmp_op <= CmpWbDone;
                  next   <= NextRetire;
                end else begin
                  phase <= PhaseAck;
                end
              end

              ResMiss: begin
                if (pass_kind == PopRead || pass_kind == PopUpgrade) begin
                  phase       <= PhaseMemory;
                  rd_issued   <= 1'b0;
                  grant       <= result_i.action.grant;
                  from_memory <= 1'b1;
                  beats       <= '0;
                end else begin
                  // Dirty data that the LLC cannot take goes to memory
                  phase       <= PhaseOutput;
                  to_memory   <= 1'b1;
                  from_memory <= 1'b0;
                  next        <= (pass_kind == PopWriteback) ? NextRetire : NextAck;
                end
                if (pass_kind == PopWriteback) begin
                  cmp_op <= CmpWbDone;
                end
              end

              ResSfPending: begin
                phase        <= PhaseIssue;
                pass_kind    <= PopSfUpdate;
                books_data_q <= books_data_of(PopSfUpdate);
                books_room_q <= pass_books_room(PopSfUpdate, request.op);
                pass_first   <= 1'b0;
                grant        <= result_i.action.grant;
              end

              ResDataSent: begin
                phase <= PhaseAck;
                grant <= result_i.action.grant;
              end

              ResDone: begin
                unique case (pass_kind)
                  PopUpgrade: begin
                    phase  <= PhaseComplete;
                    cmp_op <= CmpGrant;
                    grant  <= result_i.action.grant;
                    next   <= NextAck;
                  end
                  PopWriteback: begin
                    phase  <= PhaseComplete;
                    cmp_op <= CmpWbDone;
                    next   <= NextRetire;
                  end
                  default: begin
                    phase <= PhaseAck;
                  end
                endcase
              end

              default: begin
                phase  <= PhaseComplete;
                cmp_op <= CmpError;
                next   <= NextRetire;
              end
            endcase
          end
        end

        PhaseSleep: begin
          if (sleep_on_commit ? commit_i : space_freed_i) begin
            phase <= replay_phase;
          end
        end

        // Snoop every other holder, then collect the answers and any dirty line
        PhaseSnoop: begin
          if (snp_gnt_i) begin
            snoop_offer <= 1'b0;
          end
          if (snoop_sent) begin
            snoop_todo  <= snoop_todo & ~snoop_next;
            snoop_wait  <= (snoop_wait | snoop_next) & ~(rsp_here ? responder : '0);
            snoop_offer <= snoop_more;
          end
          if (snoop_finished) begin
            snoop_done <= 1'b1;
            pass_first <= 1'b0;
            if (snoop_data) begin
              phase        <= PhaseOutput;
              to_memory    <= 1'b0;
              from_memory  <= 1'b0;
              pass_kind    <= PopSnoopData;
              books_data_q <= books_data_of(PopSnoopData);
              books_room_q <= pass_books_room(PopSnoopData, request.op);
              next         <= NextIssue;
              grant        <= (request.op == ReqRdShared) ? MesiS : MesiM;
            end else begin
              phase <= PhaseIssue;
            end
          end
        end

        PhaseMemory: begin
          if (rd_gnt_i) begin
            rd_issued <= 1'b1;
          end
          if (beats == 2'd2) begin
            phase        <= PhaseOutput;
            to_memory    <= 1'b0;
            pass_kind    <= PopFill;
            books_data_q <= books_data_of(PopFill);
            books_room_q <= pass_books_room(PopFill, request.op);
            next         <= NextIssue;
          end
        end

        PhasePull: begin
          if (pulled) begin
            phase <= PhaseIssue;
          end
        end

        PhaseOutput: begin
          if (out_done_i) begin
            unique case (next)
              NextIssue: begin
                // A poisoned memory line goes to the requester only
                if (pass_kind == PopFill && poison) begin
                  phase <= PhaseAck;
                end else begin
                  phase      <= PhaseIssue;
                  pass_first <= 1'b0;
                end
              end
              NextRetire: begin
                phase <= PhaseComplete;
              end
              default: begin
                phase <= PhaseAck;
              end
            endcase
          end
        end

        PhaseComplete: begin
          if (cmp_gnt_i) begin
            phase <= PhaseSent;
          end
        end

        // Wait for the completion to leave on the link. It can wait for a credit in the home's
        // output register and the mesh port's link queue, and the line stays held until then.
        PhaseSent: begin
          if (cmp_sent_i) begin
            unique case (next)
              NextPull:   phase <= PhasePull;
              NextRetire: phase <= PhaseRetire;
              default:    phase <= PhaseAck;
            endcase
          end
        end

        // Hold the line until the requester's CompAck
        PhaseAck: begin
          if (ack_seen || (rsp_here && rsp_i.op == RspCompAck)) begin
            phase <= PhaseRetire;
          end
        end

        PhaseRetire: begin
          if (retire_gnt_i) begin
            phase <= PhaseIdle;
          end
        end

        default: begin
          phase <= PhaseIdle;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Requests to the shared ports
  // ---------------------------------------------------------------------------

  assign active_o = (phase != PhaseIdle);
  // Hold back-invalidations of the line while a pass is in flight and from the first settled
  // pass until retirement, sleeps for a way or an entry included. Before that, the tracker checks
  // the buffer itself. The pass in flight covers an entry made behind it (a flush's), which must
  // not snoop before that pass's grant or ERROR. A flagged first pass in flight does not hold,
  // since it is turned back with no action. An idle tracker keeps its last line and settled bit,
  // so it must not hold that line.
  assign holds_line_o = active_o && (settled || (phase == PhasePass && !recheck));
  assign addr_o = request.addr;
  assign domain_o = request.domain;

  assign check_req_o = (phase == PhaseCheck);

  always_comb begin
    issue_op_o = '0;
    issue_op_o.valid = 1'b1;
    issue_op_o.kind = pass_kind;
    issue_op_o.id = home_id_t'(Index);
    issue_op_o.req = request.op;
    issue_op_o.addr = request.addr;
    issue_op_o.domain = request.domain;
    issue_op_o.core = request.core;
    issue_op_o.txn = request.txn;
    issue_op_o.first = pass_first;
    issue_op_o.recheck = recheck;
    issue_op_o.books_data = books_data_q;
    issue_op_o.books_room = books_room_q;
    issue_op_o.dirty = (pass_kind == PopWriteback) || (pass_kind == PopSnoopData);
    issue_op_o.data_src   = (pass_kind inside {PopFill, PopWriteback, PopSnoopData}) ?
        DataSrcTracker : DataSrcNone;
    issue_op_o.flags[PopFlagPoison] = (pass_kind == PopFill) && poison;
    issue_op_o.flags[PopFlagSnoopDone] = snoop_done;
    issue_op_o.flags[PopFlagExclusive] = (grant == MesiE) || (grant == MesiM);
  end
  assign issue_req_o = asking_q[1];
  assign issue_fresh_o = entered_q;

  assign snp_req_o = snoop_offer;
  assign snp_op_o = snoop_op;
  assign snp_core_o = snoop_core;

  assign rd_req_o = (phase == PhaseMemory) && !rd_issued;

  assign cmp_req_o = (phase == PhaseComplete);
  assign cmp_op_o = cmp_op;
  assign cmp_state_o = (cmp_op == CmpGrant) ? grant : MesiI;

  assign out_req_o = (phase == PhaseOutput);
  assign out_to_memory_o = to_memory;
  assign out_from_memory_o = from_memory;
  assign out_state_o = grant;
  assign out_poison_o = from_memory && poison;

  assign retire_req_o = (phase == PhaseRetire) && !wq_wait;

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Keep the registered snoop offer equal to the cores still to snoop
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snoop_offer == ((phase == PhaseSnoop) && (snoop_todo != '0) && !snoop_sent))
  else $error("rl_home_tracker: snoop offer out of step with the cores to snoop");

  // Apply a grant in the snoop phase, to a core still in the list
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snoop_sent |-> phase == PhaseSnoop && (snoop_todo & snoop_next) != '0)
  else $error("rl_home_tracker: snoop grant taken outside the snoop phase");

  // Take a snoop grant only for an offer, and remove exactly the granted core a cycle later, so
  // that no core is snooped twice
  sharers_t granted_core;

  always_ff @(posedge clk_i) begin
    granted_core <= snoop_next;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_gnt_i |-> snoop_offer)
  else $error("rl_home_tracker: snoop grant without an offer");
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_sent |-> snoop_next == granted_core)
  else $error("rl_home_tracker: snoop list changed between the grant and its update");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snoop_sent |=> (snoop_todo & granted_core) == '0)
  else $error("rl_home_tracker: snooped core still waits to be snooped");

  // Leave the completion wait only when the completion is on the link, which no other phase sees
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   phase == PhaseSent && !cmp_sent_i |=> phase == PhaseSent)
  else $error("rl_home_tracker: completion wait left before the completion was sent");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_sent_i |-> phase == PhaseSent)
  else $error("rl_home_tracker: completion sent for a tracker that waits for none");

  // Keep the tracker active, and its line held once settled, from the grant of a completion
  // until the completion has been sent
  logic cmp_unsent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_unsent <= 1'b0;
    end else if (cmp_gnt_i) begin
      cmp_unsent <= 1'b1;
    end else if (cmp_sent_i) begin
      cmp_unsent <= 1'b0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_gnt_i |-> !cmp_unsent)
  else $error("rl_home_tracker: second completion granted before the first was sent");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_unsent |-> active_o)
  else $error("rl_home_tracker: tracker freed with its completion unsent");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmp_unsent && settled |-> holds_line_o)
  else $error("rl_home_tracker: line released with its completion unsent");

  // Keep the registered issue flags equal to the phase
  logic in_issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_issue_q <= 1'b0;
    else in_issue_q <= (phase == PhaseIssue) && !issue_gnt_i;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   asking_q == {AskCopies{phase == PhaseIssue}})
  else $error("rl_home_tracker: issue request flag differs from the phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   entered_q == {FreshCopies{(phase == PhaseIssue) && !in_issue_q}})
  else $error("rl_home_tracker: fresh flag differs from the phase");

  // Ask with the flag only for a first pass that follows a passed check
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   recheck && phase == PhaseIssue |-> pass_first && !settled)
  else $error("rl_home_tracker: later pass flagged for a second check");

  // Keep the flag of a pass in flight equal to the one it carries
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_here |-> recheck == result_i.op.recheck)
  else $error("rl_home_tracker: flag of the pass in flight differs from the issued one");

  // Turn back only a flagged pass, and send it to the check
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_here && status == ResRecheck |-> result_i.op.recheck && pass_first
                   ##1 phase == PhaseCheck && !recheck)
  else $error("rl_home_tracker: turned-back pass did not return to the check");

  // Keep the booking flags equal to those of the pass kind
  assert property (@(posedge clk_i) disable iff (!rst_ni) books_data_q == books_data_of(
      pass_kind
  ) && books_room_q == pass_books_room(
      pass_kind, request.op
  ))
  else $error("rl_home_tracker: booking flags differ from pass kind %s", pass_kind.name());

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
