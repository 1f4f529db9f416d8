// Tag pipeline action decode

module rl_pipe_decode
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned CoreBits = core_width(Cfg)
) (
    // The pipeline itself uses the ids, addresses, way numbers, slot and group
    /* verilator lint_off UNUSEDSIGNAL */
    input  pipe_op_t     op_i,
    input  pipe_lookup_t lookup_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output pipe_action_t action_o
);

  // ---------------------------------------------------------------------------
  // Building blocks of an action
  // ---------------------------------------------------------------------------

  // Each helper reads only the lookup fields that its step needs
  /* verilator lint_off UNUSEDSIGNAL */

  // Filter can hold an entry for the line
  function automatic logic sf_can_place(pipe_lookup_t lookup);
    return lookup.sf_hit || (lookup.sf_victim_ok && (!lookup.sf_victim_valid || lookup.binv_avail));
  endfunction

  // Status of a pass that finds no filter way or no back-invalidation entry
  function automatic res_status_e sf_full_status(pipe_lookup_t lookup);
    return lookup.sf_victim_ok ? ResNoBuffer : ResNoWay;
  endfunction

  // Write the filter entry into the hit way or the victim way
  function automatic pipe_action_t sf_write(pipe_action_t action, pipe_lookup_t lookup, logic excl,
                                            sharers_t sharers);
    action.sf_we          = 1'b1;
    action.sf_touch       = 1'b1;
    action.sf_new_valid   = (sharers != '0);
    action.sf_new_excl    = excl && (sharers != '0);
    action.sf_new_sharers = sharers;
    if (lookup.sf_hit) begin
      action.sf_way_sel = WaySelHit;
    end else begin
      action.sf_way_sel     = WaySelVictim;
      action.sf_victim_binv = lookup.sf_victim_valid;
      action.sf_lfsr_step   = 1'b1;
    end
    return action;
  endfunction

  // LLC cannot take a line that misses: the domain is closing, the offset is marked, or every
  // owned way holds an uncorrectable entry. A pass that can place a line booked its buffers at
  // issue, so a victim way is all that it needs.
  function automatic logic llc_no_place(pipe_lookup_t lookup);
    return lookup.domain_closed || lookup.llc_marked || !lookup.llc_victim_ok;
  endfunction

  // Write the line into the hit way, or allocate the victim way
  function automatic pipe_action_t llc_write(pipe_action_t action, pipe_lookup_t lookup,
                                             logic dirty);
    action.llc_tag_we    = 1'b1;
    action.llc_new_valid = 1'b1;
    action.data_write    = 1'b1;
    action.llc_touch     = 1'b1;
    if (lookup.llc_hit) begin
      action.llc_way_sel   = WaySelHit;
      action.llc_new_dirty = dirty || lookup.llc_hit_dirty;
    end else begin
      action.llc_way_sel   = WaySelVictim;
      action.llc_new_dirty = dirty;
      action.victim_wb     = lookup.llc_victim_valid && lookup.llc_victim_dirty;
      action.llc_lfsr_step = 1'b1;
    end
    return action;
  endfunction

  // Send the line from the LLC on a hit, or leave it to memory on a miss
  function automatic pipe_action_t read_line(pipe_action_t action, pipe_lookup_t lookup, logic excl,
                                             sharers_t sharers, mesi_e grant);
    action.grant = grant;
    if (lookup.llc_hit) begin
      // A read hit returns its data whatever the filter still needs
      action.data_read_core = 1'b1;
      action.llc_way_sel    = WaySelHit;
      action.llc_touch      = 1'b1;
      if (sf_can_place(lookup)) begin
        action        = sf_write(action, lookup, excl, sharers);
        action.status = ResDataSent;
      end else begin
        action.status = ResSfPending;
      end
    end else if (sf_can_place(lookup)) begin
      action        = sf_write(action, lookup, excl, sharers);
      action.status = ResMiss;
    end else begin
      action.status = sf_full_status(lookup);
    end
    return action;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Lookup as seen from the requester
  // ---------------------------------------------------------------------------

  sharers_t requester;
  sharers_t sf_others;
  logic     sf_sharer;
  logic     sf_owner;
  logic     sf_other_owner;
  logic     snoop_done;
  logic     granted_exclusive;
  logic     shared_request;
  logic     shared_read;
  logic     upgrade_as_sharer;
  logic     closed;
  logic     no_translation;
  logic     sf_lost;

  assign requester = sharers_t'(1) << op_i.core[CoreBits-1:0];
  assign sf_others = lookup_i.sf_hit ? (lookup_i.sf_hit_sharers & ~requester) : '0;
  assign sf_sharer = lookup_i.sf_hit && ((lookup_i.sf_hit_sharers & requester) != '0);
  assign sf_owner = sf_sharer && lookup_i.sf_hit_excl && (sf_others == '0);
  assign sf_other_owner = lookup_i.sf_hit && lookup_i.sf_hit_excl && (sf_others != '0);

  assign snoop_done = op_i.flags[PopFlagSnoopDone];
  assign granted_exclusive = op_i.flags[PopFlagExclusive];

  assign shared_request = (op_i.req == ReqRdShared);
  assign shared_read = (op_i.kind == PopRead) && shared_request;
  assign upgrade_as_sharer = (op_i.kind == PopUpgrade) && sf_sharer;
  assign closed = lookup_i.llc_closed || lookup_i.sf_closed;
  assign no_translation = lookup_i.err_no_slot || lookup_i.err_map;
  assign sf_lost = lookup_i.sf_marked && !lookup_i.sf_hit;

  // Error of a core request, in order of precedence
  res_status_e request_error;
  res_status_e writeback_error;

  always_comb begin
    writeback_error = ResDone;
    if (lookup_i.err_no_slot) begin
      writeback_error = ResErrSlot;
    end else if (lookup_i.err_map) begin
      writeback_error = ResErrMap;
    end else if (lookup_i.llc_unowned || lookup_i.sf_unowned) begin
      writeback_error = ResErrOwner;
    end

    request_error = writeback_error;
    if (writeback_error == ResDone) begin
      if (lookup_i.domain_closed) begin
        request_error = ResErrClosing;
      end else if ((lookup_i.llc_marked && !lookup_i.llc_hit) ||
                   (lookup_i.sf_marked && !lookup_i.sf_hit)) begin
        request_error = ResErrPoison;
      end
    end
  end

  // Filter entry and grant of an RD_SHARED
  logic     shared_excl;
  sharers_t shared_sharers;
  mesi_e    shared_grant;

  always_comb begin
    if (snoop_done) begin
      // Snooped owner and requester are both listed, whatever the owner answered
      shared_excl    = 1'b0;
      shared_sharers = (lookup_i.sf_hit ? lookup_i.sf_hit_sharers : '0) | requester;
    end else if (sf_others == '0) begin
      // No other holder: grant E
      shared_excl    = 1'b1;
      shared_sharers = requester;
    end else begin
      // Shared: add the requester
      shared_excl    = 1'b0;
      shared_sharers = lookup_i.sf_hit_sharers | requester;
    end
    shared_grant = shared_excl ? MesiE : MesiS;
  end

  // ---------------------------------------------------------------------------
  // Protocol table
  // ---------------------------------------------------------------------------

  pipe_action_t action;

  always_comb begin
    action = '0;

    if (op_i.valid) begin
      unique case (op_i.kind)

        // RD_SHARED, RD_UNIQUE and UPGRADE
        PopRead, PopUpgrade: begin
          if (request_error != ResDone) begin
            action.status = request_error;
          end else if (closed) begin
            action.status = ResClosed;
          end else if (upgrade_as_sharer) begin
            // UPGRADE from a sharer: invalidate the others, dataless grant M
            if (!snoop_done && sf_others != '0) begin
              action.status = ResSnoop;
            end else begin
              action        = sf_write(action, lookup_i, 1'b1, requester);
              action.grant  = MesiM;
              action.status = ResDone;
            end
          end else if (shared_read) begin
            // RD_SHARED: snoop an exclusive owner, else LLC or memory
            if (!snoop_done && sf_other_owner) begin
              action.status = ResSnoop;
            end else begin
              action = read_line(action, lookup_i, shared_excl, shared_sharers, shared_grant);
            end
          end else begin
            // RD_UNIQUE, and UPGRADE from a core that is no longer a sharer
            if (!snoop_done && sf_others != '0) begin
              action.status = ResSnoop;
            end else begin
              action = read_line(action, lookup_i, 1'b1, requester, MesiM);
            end
          end
        end

        // WRITEBACK with its pulled data: the owner's line is written, a stale one dropped
        PopWriteback: begin
          if (writeback_error != ResDone) begin
            action.status = writeback_error;
          end else if (lookup_i.sf_marked && !lookup_i.sf_hit) begin
            // The lost entry may have been the owner's, so the data cannot be judged
            action.status = ResErrPoison;
          end else if (closed) begin
            action.status = ResClosed;
          end else if (!sf_owner) begin
            action.status = ResStale;
          end else if (lookup_i.llc_hit) begin
            action        = llc_write(action, lookup_i, 1'b1);
            action.status = ResDone;
          end else if (llc_no_place(lookup_i)) begin
            // No allocation while the domain closes or on a marked offset
            action.status = ResMiss;
          end else begin
            action        = llc_write(action, lookup_i, 1'b1);
            action.status = ResDone;
          end

          // Drop the owner from the filter
          if (action.status == ResDone || action.status == ResMiss) begin
            action = sf_write(action, lookup_i, 1'b0, sf_others);
          end
        end

        // Dirty data from a snooped owner
        PopSnoopData: begin
          if (no_translation) begin
            action.status = shared_request ? ResMiss : ResDone;
          end else if (closed) begin
            action.status = ResClosed;
          end else if (!lookup_i.sf_unowned && !sf_lost && !sf_can_place(lookup_i)) begin
            action.status = sf_full_status(lookup_i);
          end else if (!shared_request) begin
            // RD_UNIQUE or UPGRADE: the requester now holds the line in M
            action.status = ResDone;
          end else if (lookup_i.llc_unowned || (!lookup_i.llc_hit && llc_no_place(lookup_i))) begin
            // Every owned way may have turned uncorrectable since the first pass, so a miss
            // that finds nowhere to go writes the line to memory
            action.status = ResMiss;
          end else begin
            action        = llc_write(action, lookup_i, 1'b1);
            action.status = ResDone;
          end

          // Record the new holders. The data has already gone to the requester, so a miss at a
          // filter-marked offset finishes without an entry rather than wait for a way that an
          // uncorrectable entry may hold until a command invalidates it.
          if ((action.status == ResDone || action.status == ResMiss) &&
              !no_translation && !lookup_i.sf_unowned && !sf_lost) begin
            if (shared_request) begin
              action = sf_write(action, lookup_i, 1'b0,
                                (lookup_i.sf_hit ? lookup_i.sf_hit_sharers : '0) | requester);
              action.grant = MesiS;
            end else begin
              action       = sf_write(action, lookup_i, 1'b1, requester);
              action.grant = MesiM;
            end
          end
        end

        // Filter update left over by a read hit
        PopSfUpdate: begin
          if (no_translation || lookup_i.sf_unowned) begin
            action.status = ResDone;
          end else if (lookup_i.sf_closed) begin
            action.status = ResClosed;
          end else if (sf_lost) begin
            // Drop the update for the same reason as the snooped data above
            action.status = ResDone;
          end else if (!sf_can_place(lookup_i)) begin
            action.status = sf_full_status(lookup_i);
          end else if (granted_exclusive) begin
            action        = sf_write(action, lookup_i, 1'b1, requester);
            action.status = ResDone;
          end else begin
            action = sf_write(action, lookup_i, 1'b0,
                              (lookup_i.sf_hit ? lookup_i.sf_hit_sharers : '0) | requester);
            action.status = ResDone;
          end
        end

        // Memory data: allocate clean, wait for a closed block, or leave the line to the
        // requester alone
        PopFill: begin
          if (no_translation || lookup_i.llc_unowned || lookup_i.domain_closed ||
              op_i.flags[PopFlagPoison] || lookup_i.llc_hit) begin
            action.status = ResStale;
          end else if (lookup_i.llc_closed) begin
            action.status = ResClosed;
          end else if (!lookup_i.llc_victim_ok) begin
            action.status = ResStale;
          end else begin
            action        = llc_write(action, lookup_i, 1'b0);
            action.status = ResDone;
          end
        end

        // Back-invalidation and flush data: write a hit in place, a miss goes to memory
        PopBinvData, PopFlushData: begin
          if (no_translation || lookup_i.llc_unowned) begin
            action.status = ResMiss;
          end else if (lookup_i.llc_closed) begin
            action.status = ResClosed;
          end else if (lookup_i.llc_hit) begin
            action        = llc_write(action, lookup_i, 1'b1);
            action.status = ResDone;
          end else begin
            action.status = ResMiss;
          end
        end

        default: begin
          action.status = ResDone;
        end
      endcase

      // Turn back a flagged first pass ahead of every other status, errors included. A migration
      // entry of its line was made after the order check, and that entry has to go first.
      if (op_i.first && op_i.recheck) begin
        action        = '0;
        action.status = ResRecheck;
      end

      // Count each core request once, on the pass that settles it
      action.count_access = op_i.first &&
          (op_i.kind == PopRead || op_i.kind == PopUpgrade || op_i.kind == PopWriteback) &&
          !res_turned_back(action.status) &&
          (action.status < ResErrSlot);
      action.count_miss = action.count_access && !lookup_i.llc_hit;

      action.release_booking = op_i.books_data && !action.data_read_core;
    end
  end

  assign action_o = action;

`ifndef SYNTHESIS
  logic replay_or_error;
  logic writes_state;

  assign replay_or_error = res_turned_back(action.status) ||
      (action.status >= ResErrSlot);
  assign writes_state = action.llc_tag_we || action.data_write || action.victim_wb ||
      action.sf_we || action.sf_victim_binv;

  // Change no state on a replay or an error
  always_comb begin
    assert final (!(op_i.valid && replay_or_error && writes_state))
    else $error("rl_pipe_decode: status %s with a write", action.status.name());
  end

  // Turn back a flagged first pass with no action at all
  always_comb begin
    assert final (!(op_i.valid && action.status == ResRecheck &&
                    (action.data_read_core || action.grant != MesiI || writes_state)))
    else $error("rl_pipe_decode: turned-back first pass with an action");
  end

  // Allocate only into a victim way, and only for a pass that booked its buffers
  always_comb begin
    assert final (!(op_i.valid && action.llc_tag_we && action.llc_way_sel == WaySelVictim
                    && !lookup_i.llc_victim_ok))
    else $error("rl_pipe_decode: allocation without a victim way");
    assert final (!(op_i.valid && action.victim_wb && !op_i.books_room))
    else $error("rl_pipe_decode: dirty victim of a pass that booked no room");
  end

  // Read the LLC only for a booked pass, and never with a victim write-back
  always_comb begin
    assert final (!action.data_read_core || op_i.books_data)
    else $error("rl_pipe_decode: data read without a booking");
    assert final (!(action.data_read_core && action.victim_wb))
    else $error("rl_pipe_decode: data read and victim write-back in one pass");
  end
`endif

endmodule
