// Tracker pass issue arbiter

module rl_home_issue
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgLarge,
    localparam int unsigned Trackers = Cfg.NumTrackers,
    localparam int unsigned UrgentAfter = Trackers - 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Tracker passes
    input  logic     [Trackers-1:0]                       issue_req_i,
    input  logic     [Trackers-1:0][IssueFreshCopies-1:0] issue_fresh_i,
    input  pipe_op_t [Trackers-1:0]                       issue_op_i,
    output logic     [Trackers-1:0]                       issue_gnt_o,

    // Back-invalidation passes
    input  logic     binv_op_valid_i,
    input  pipe_op_t binv_op_i,
    output logic     binv_op_ready_o,

    // Tag pipeline and data-out booking
    output logic     op_valid_o,
    input  logic     op_ready_i,
    input  logic     room_i,
    output pipe_op_t op_o,
    input  logic     can_book_i,
    output logic     book_o
);

  localparam int unsigned CountWidth = $clog2(UrgentAfter + 2);

  logic                      booked_last;
  logic                      binv_turn;
  logic                      binv_selected;
  logic       [Trackers-1:0] issue_grant;
  logic                      issue_any;
  logic                      last_read;
  logic                      binv_after_read;

  // Keep each tracker's domain from the cycle before. A tracker loads its request only while
  // idle and never asks in the cycle after, so the copy is current for every asking pass, and
  // the compares with the held and preferred domains stay off the picks.
  domain_id_t [Trackers-1:0] domain_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < Trackers; t++) begin
      domain_q[t] <= issue_op_i[t].domain;
    end
  end

  // Hold every pass of the domain whose pass issued in the last cycle. The tag pipeline's lookup
  // at P4 then never needs the write of a pass of its own domain at P5.
  logic                      held_valid;
  domain_id_t                held_domain;
  logic       [Trackers-1:0] issue_held;
  logic                      binv_held;

  // Register copies of the hold, each for a quarter of the trackers, because one copy would drive
  // about fifty compares. The keep attribute stops synthesis from joining them.
  localparam int unsigned Copies = 4;
  localparam int unsigned RowsPerCopy = (Trackers + Copies - 1) / Copies;

  (* keep *)logic       [Copies-1:0] held_valid_copy_q;
  (* keep *)domain_id_t [Copies-1:0] held_domain_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_copy_q  <= '0;
      held_domain_copy_q <= '0;
    end else begin
      held_valid_copy_q <= {Copies{op_valid_o && op_ready_i}};
      if (op_valid_o && op_ready_i) begin
        held_domain_copy_q <= {Copies{op_o.domain}};
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      issue_held[t] = held_valid_copy_q[t/RowsPerCopy]
          && (domain_q[t] == held_domain_copy_q[t/RowsPerCopy]);
    end
  end
  assign binv_held = held_valid && (binv_op_i.domain == held_domain);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid  <= 1'b0;
      held_domain <= '0;
    end else begin
      held_valid <= op_valid_o && op_ready_i;
      if (op_valid_o && op_ready_i) begin
        held_domain <= op_o.domain;
      end
    end
  end

  // Age matrix. A pass is fresh in its first cycle of asking and is then younger than every
  // waiting pass. Passes that come fresh together are ordered by tracker index. Only the entries
  // of two waiting passes mean anything. The fresh flags come from the trackers' registers, to
  // keep the phase decode off the age matrix. Copies 0 and 1 feed the columns of the upper and
  // lower half of the rows, and copies 2 and 3 the rows of each half of the columns.
  localparam int unsigned Half = Trackers / 2;

  // Stop the build if the copy count changes, because the copy choice below names four copies
  if (IssueFreshCopies != 4) begin : gen_copy_count_check
    $error("rl_home_issue: the age matrix takes exactly four fresh copies");
  end

  logic [Trackers-1:0]               waiting_q;
  logic [Trackers-1:0]               fresh;
  logic [Trackers-1:0][Trackers-1:0] older_q;
  logic [Trackers-1:0][Trackers-1:0] older;

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      fresh[t] = issue_fresh_i[t][0];
    end
  end

  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      for (int j = 0; j < Trackers; j++) begin
        logic [1:0] column_copy;
        logic [1:0] row_copy;
        column_copy = (i < Half) ? 2'd0 : 2'd1;
        row_copy = (j < Half) ? 2'd2 : 2'd3;
        if (i == j) older[i][j] = 1'b0;
        else if (issue_fresh_i[j][column_copy])
          older[i][j] = !issue_fresh_i[i][row_copy] || (i < j);
        else if (issue_fresh_i[i][row_copy]) older[i][j] = 1'b0;
        else older[i][j] = older_q[i][j];
      end
    end
  end

  // Order the asking passes for the picks from registers alone. Of two asking passes, the one
  // that is not waiting is the fresh one, so waiting_q stands in for the trackers' fresh flags.
  // Row t lists the passes ahead of pass t.
  logic [Trackers-1:0][Trackers-1:0] ahead;

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      for (int s = 0; s < Trackers; s++) begin
        if (s == t) ahead[t][s] = 1'b0;
        else if (waiting_q[t]) ahead[t][s] = waiting_q[s] && older_q[s][t];
        else ahead[t][s] = waiting_q[s] || (s < t);
      end
    end
  end

  // Age of the back-invalidation pass against each tracker pass, fresh in its first valid cycle
  logic                binv_waiting_q;
  logic                binv_fresh;
  logic [Trackers-1:0] binv_older_q;
  logic [Trackers-1:0] binv_older;

  logic [Trackers-1:0] binv_behind;

  assign binv_fresh  = binv_op_valid_i && !binv_waiting_q;

  // Find the waiting passes that are older than the back-invalidation pass
  assign binv_behind = binv_fresh ? '1 : ~binv_older_q;

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      binv_older[t] = binv_fresh ? 1'b0 : (fresh[t] ? 1'b1 : binv_older_q[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q      <= '0;
      older_q        <= '0;
      binv_waiting_q <= 1'b0;
      binv_older_q   <= '0;
    end else begin
      waiting_q      <= issue_req_i & ~issue_gnt_o;
      older_q        <= older;
      binv_waiting_q <= binv_op_valid_i && !binv_op_ready_o;
      binv_older_q   <= binv_older;
    end
  end

  // Keep the oldest member of a set of asking passes
  function automatic logic [Trackers-1:0] oldest(logic [Trackers-1:0] set,
                                                 logic [Trackers-1:0][Trackers-1:0] order);
    logic [Trackers-1:0] result;
    for (int t = 0; t < Trackers; t++) begin
      result[t] = set[t] && ((set & order[t]) == '0);
    end
    return result;
  endfunction

  // Resources of each pass. Room arrives late, so the pick below is made for both values of
  // room_i and room_i selects between the two at the end. The data-out credits are the same for
  // every tracker and arrive late too, so they enter only where a cycle is opened to bookings.
  localparam int unsigned RoomCases = 2;

  logic [ Trackers-1:0]               is_read;
  logic [ Trackers-1:0]               books_room;
  logic [RoomCases-1:0][Trackers-1:0] room_case;
  logic [ Trackers-1:0]               res_ok;

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      is_read[t]    = issue_op_i[t].books_data;
      books_room[t] = issue_op_i[t].books_room;
      for (int r = 0; r < RoomCases; r++) begin
        room_case[r][t] = r == 1 || !books_room[t];
      end
    end
  end
  assign res_ok = room_case[room_i] & (~is_read | {Trackers{can_book_i}});

  // Keep the fields of each pass for the next cycle. A waiting pass does not change them until it
  // is granted, so the terms that an urgent pass contributes are taken from these registers and
  // stay off the path from the trackers' pass decode.
  logic [Trackers-1:0] is_read_q;
  logic [Trackers-1:0] books_room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      is_read_q    <= '0;
      books_room_q <= '0;
    end else begin
      is_read_q    <= is_read;
      books_room_q <= books_room;
    end
  end

  // Count overtakes. A grant of a younger pass, from a tracker or the back-invalidation buffer,
  // overtakes a waiting pass when the pass had its resources in that slot, when the grant was of
  // the pass's own domain, or when the pass books data-out cycles and the grant booked them too.
  // The count is taken a cycle late from registered terms: the hold and booked_last of this
  // cycle name the domain and the booking of the grant.
  logic [Trackers-1:0]                 counted;
  logic [Trackers-1:0]                 counted_q;
  logic [Trackers-1:0]                 gnt_q;
  logic                                binv_gnt_q;
  logic [Trackers-1:0]                 overtaken;
  logic [Trackers-1:0][CountWidth-1:0] overtaken_q;
  logic [Trackers-1:0][CountWidth-1:0] overtaken_next;
  logic [Trackers-1:0]                 urgent_q;
  logic [Trackers-1:0]                 urgent_next;

  assign counted = issue_req_i & res_ok & {Trackers{op_ready_i}};

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      overtaken[t] = (((gnt_q & older_q[t]) != '0) || (binv_gnt_q && !binv_older_q[t]))
          && (counted_q[t] || issue_held[t] || (is_read[t] && booked_last));
      if (fresh[t]) overtaken_next[t] = '0;
      else if (overtaken[t] && overtaken_q[t] != CountWidth'(UrgentAfter))
        overtaken_next[t] = overtaken_q[t] + 1'b1;
      else overtaken_next[t] = overtaken_q[t];
      urgent_next[t] = overtaken_next[t] == CountWidth'(UrgentAfter);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q   <= '0;
      gnt_q       <= '0;
      binv_gnt_q  <= 1'b0;
      overtaken_q <= '0;
      urgent_q    <= '0;
    end else begin
      counted_q   <= counted & ~issue_gnt_o;
      gnt_q       <= issue_gnt_o;
      binv_gnt_q  <= binv_op_ready_o;
      overtaken_q <= overtaken_next;
      urgent_q    <= urgent_next;
    end
  end

  // Keep back the passes that an urgent pass competes with, in every cycle: the younger passes
  // of its own domain, so that only an older pass can hold it, the younger bookings when it
  // books, and the younger room bookings when it books room. In a cycle after a tracker pass
  // in which every urgent pass is held, the other domains' room bookings may go: the tracker
  // pass's slot and this one open at most one interval without room between them.
  logic [Trackers-1:0] urgent;
  logic [Trackers-1:0] kept;
  logic [Trackers-1:0] kept_waiting;
  logic                binv_kept;

  // A pass that is asking and not fresh is a waiting one, so the urgent terms come from registers
  assign urgent = urgent_q & waiting_q;

  // Find the passes that each urgent pass keeps back a cycle ahead, from the ages, domains and
  // kinds of this cycle, which a waiting pass keeps. Row t lists the passes p that will keep
  // pass t back if p still waits, so the only change by the next cycle, the pass granted in
  // this one, is taken out there with gnt_q. A pass that is fresh in the next cycle is behind
  // every urgent pass, so its row holds the urgent passes of its domain, and whether it is kept
  // back as a booking or room booking pass is added when its own kind is known.
  logic [Trackers-1:0][Trackers-1:0] same_domain;
  logic [Trackers-1:0][Trackers-1:0] keeps_next;
  logic [Trackers-1:0][Trackers-1:0] keeps_q;

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      for (int p = 0; p < Trackers; p++) begin
        logic related;
        same_domain[t][p] = issue_op_i[t].domain == issue_op_i[p].domain;
        related = same_domain[t][p] || (is_read[t] && is_read[p])
            || (books_room[t] && books_room[p]);
        keeps_next[t][p] = urgent_next[p] && issue_req_i[p]
            && (issue_req_i[t] ? older[p][t] && related : same_domain[t][p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) keeps_q <= '0;
    else keeps_q <= keeps_next;
  end

  // Add the kinds of the fresh passes last
  logic urgent_read;
  logic urgent_room;

  assign urgent_read = ((urgent & is_read_q) != '0);
  assign urgent_room = ((urgent & books_room_q) != '0);

  // Note a cycle ahead, for each tracker, whether every urgent pass is of its domain. The hold
  // of the next cycle is of the granted tracker's domain, so the registered grant then selects
  // whether every urgent pass is held, and no hold is found after a back-invalidation pass. The
  // pass granted in between is of the held domain, so leaving it in the set changes no outcome.
  logic       [Trackers-1:0] urgent_asking;
  domain_id_t                urgent_ones;
  domain_id_t                urgent_zeros;
  logic       [Trackers-1:0] urgent_of_domain;
  logic       [Trackers-1:0] urgent_of_domain_q;

  always_comb begin
    urgent_asking = urgent_next & issue_req_i;
    urgent_ones   = '0;
    urgent_zeros  = '0;
    for (int t = 0; t < Trackers; t++) begin
      urgent_ones |= urgent_asking[t] ? issue_op_i[t].domain : '0;
      urgent_zeros |= urgent_asking[t] ? ~issue_op_i[t].domain : '0;
    end
    for (int t = 0; t < Trackers; t++) begin
      urgent_of_domain[t] = ((urgent_ones & ~issue_op_i[t].domain) == '0)
          && ((urgent_zeros & issue_op_i[t].domain) == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) urgent_of_domain_q <= '0;
    else urgent_of_domain_q <= urgent_of_domain;
  end

  // Take the grant out with register copies of gnt_q, each for a quarter of the rows, because
  // one flag would drive about a hundred loads
  (* keep *) logic [Copies-1:0][Trackers-1:0] gnt_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) gnt_copy_q <= '0;
    else gnt_copy_q <= {Copies{issue_gnt_o}};
  end

  // Let the room bookings of other domains go when every urgent pass is held after a tracker
  // pass
  logic [Copies-1:0] urgent_all_held;

  always_comb begin
    for (int c = 0; c < Copies; c++) begin
      urgent_all_held[c] = ((gnt_copy_q[c] & urgent_of_domain_q) != '0);
    end
  end

  // A held pass is no candidate, so the picks take the room bookings of the held domain as
  // passing too, which keeps its own hold off this term. The preference counts them as kept.
  // The row of a fresh pass holds only the urgent passes of its own domain, which are held
  // when it is, so its stale kind may take part in the first term.
  logic [  Copies-1:0] urgent_room_keeps;
  logic [Trackers-1:0] keeps_any;
  logic [Trackers-1:0] kept_fresh;
  logic [Trackers-1:0] kept_held;

  assign urgent_room_keeps = urgent_room ? ~urgent_all_held : '0;

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      keeps_any[t] = ((keeps_q[t] & ~gnt_copy_q[t/RowsPerCopy]) != '0);
      kept_fresh[t] = !waiting_q[t] && ((is_read[t] && urgent_read)
          || (books_room[t] && urgent_room_keeps[t/RowsPerCopy]));
      kept_waiting[t] = keeps_any[t] && !(books_room_q[t] && urgent_all_held[t/RowsPerCopy]);
      kept[t] = kept_waiting[t] || kept_fresh[t];
      kept_held[t] = issue_held[t] ? keeps_any[t] || (!waiting_q[t]
          && ((is_read[t] && urgent_read) || (books_room[t] && urgent_room))) : kept[t];
    end
  end

  // Keep back the back-invalidation pass behind an older urgent pass of its domain
  always_comb begin
    binv_kept = 1'b0;
    for (int p = 0; p < Trackers; p++) begin
      binv_kept |= urgent[p] && binv_behind[p] && (domain_q[p] == binv_op_i.domain);
    end
  end

  // Prefer another domain when every waiting pass of the other kind that is not kept back was of
  // one domain in the cycle before. The cycle after a grant takes the other kind and holds the
  // granted domain, so granting that domain would leave it empty. The preference only orders the
  // allowed passes, so it is taken from registers and without the resources to keep it off the
  // pick.
  logic       [Trackers-1:0] ready_read;
  logic       [Trackers-1:0] ready_other;
  domain_id_t                read_domains;
  domain_id_t                other_domains;
  domain_id_t                read_zeros;
  domain_id_t                other_zeros;
  logic                      single_read;
  logic                      single_other;
  logic                      single_read_q;
  logic                      single_other_q;
  domain_id_t                read_domain_q;
  domain_id_t                other_domain_q;
  logic       [Trackers-1:0] prefer_read;
  logic       [Trackers-1:0] prefer_other;

  // Find one domain bit by bit: the ready passes are of one domain when none of its bits is set
  // in one pass and clear in another. The domain registered with the flag is the OR of theirs,
  // which is read only while the flag is set.
  always_comb begin
    read_domains  = '0;
    other_domains = '0;
    read_zeros    = '0;
    other_zeros   = '0;
    for (int t = 0; t < Trackers; t++) begin
      read_domains |= ready_read[t] ? domain_q[t] : '0;
      other_domains |= ready_other[t] ? domain_q[t] : '0;
      read_zeros |= ready_read[t] ? ~domain_q[t] : '0;
      other_zeros |= ready_other[t] ? ~domain_q[t] : '0;
    end
    single_read  = (ready_read != '0) && ((read_domains & read_zeros) == '0);
    single_other = (ready_other != '0) && ((other_domains & other_zeros) == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_read_q  <= 1'b0;
      single_other_q <= 1'b0;
      read_domain_q  <= '0;
      other_domain_q <= '0;
    end else begin
      single_read_q  <= single_read;
      single_other_q <= single_other;
      read_domain_q  <= read_domains;
      other_domain_q <= other_domains;
    end
  end

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      prefer_read[t]  = !(single_other_q && (domain_q[t] == other_domain_q));
      prefer_other[t] = !(single_read_q && (domain_q[t] == read_domain_q));
    end
  end

  // Pick for each value of room_i. Every younger pass is blocked while an urgent pass is neither
  // held nor kept back and has room if it books room. The urgent pass's credits are left out to
  // keep can_book_i off this term, so a booking pass blocks the younger passes while it waits for
  // credits too. In a held cycle the other domains' passes that are not kept back can still go,
  // which keeps the cycle in use.
  //
  // A pass ahead of one that is not blocked is not blocked either, so the passes that are not
  // blocked are the oldest ones of any set. The searches therefore run on the passes that are
  // not kept back, and blocking only chooses at the end between the oldest preferred pass and
  // the oldest pass, which keeps the blocking term off the searches.
  logic     [RoomCases-1:0][Trackers-1:0] block_case;
  logic     [RoomCases-1:0][Trackers-1:0] unblocked_case;
  logic     [RoomCases-1:0][Trackers-1:0] allowed_case;
  logic     [RoomCases-1:0]               binv_open_case;
  logic     [RoomCases-1:0]               booking_open_case;
  logic     [RoomCases-1:0]               issue_any_case;
  logic     [RoomCases-1:0][Trackers-1:0] grant_case;
  pipe_op_t [RoomCases-1:0]               selected_case;

  // Search the reads once, as no read books room
  logic     [ Trackers-1:0]               candidate;
  logic     [ Trackers-1:0]               read_set;
  logic     [ Trackers-1:0]               oldest_read;
  logic     [ Trackers-1:0]               oldest_preferred_read;

  assign candidate = issue_req_i & ~issue_held & ~kept;
  assign read_set = candidate & is_read;
  assign oldest_read = oldest(read_set, ahead);
  assign oldest_preferred_read = oldest(read_set & prefer_read, ahead);

  pipe_op_t selected_read_oldest;
  pipe_op_t selected_read_preferred;

  rl_onehot_mux #(
      .Count(Trackers),
      .T    (pipe_op_t)
  ) u_read_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(oldest_read),
      .data_i  (issue_op_i),
      .data_o  (selected_read_oldest)
  );

  rl_onehot_mux #(
      .Count(Trackers),
      .T    (pipe_op_t)
  ) u_read_preferred_mux (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .select_i(oldest_preferred_read),
      .data_i  (issue_op_i),
      .data_o  (selected_read_preferred)
  );

  for (genvar r = 0; r < RoomCases; r++) begin : gen_room
    logic [Trackers-1:0] other_set;
    logic [Trackers-1:0] oldest_other;
    logic [Trackers-1:0] oldest_preferred_other;
    logic                read_preferred_open;
    logic                other_preferred_open;
    logic [Trackers-1:0] grant_read;
    logic [Trackers-1:0] grant_other;
    logic                reads_waiting;
    logic                others_ready;
    logic                read_turn;

    // Take the urgent passes' room needs from registers, as they are waiting passes
    assign block_case[r] = urgent & (r == 1 ? '1 : ~books_room_q) & ~issue_held & ~kept_waiting;

    always_comb begin
      for (int t = 0; t < Trackers; t++) begin
        unblocked_case[r][t] = ((ahead[t] & block_case[r]) == '0);
      end
    end

    assign allowed_case[r] = candidate & room_case[r] & unblocked_case[r];
    assign binv_open_case[r] = binv_op_valid_i && !binv_held && !binv_kept
        && ((binv_behind & block_case[r]) == '0);

    // Give every cycle that could book to a read. Reads can use only every other cycle and the
    // other passes any cycle, so taking turns here would let reads that wait for a booking fill
    // the trackers, and the cycles between bookings would then find no pass to issue. The
    // cycles between bookings still go to the other passes, and the urgent passes bound their
    // wait. After a read and a back-invalidation pass, the cycle goes to the other passes when
    // one is ready, or reads and back-invalidation passes of other domains would alternate with
    // no cycle for a fill, snoop-data or filter-update pass.
    assign other_set = candidate & ~is_read & room_case[r];
    assign reads_waiting = ((read_set & unblocked_case[r]) != '0);
    assign others_ready = ((other_set & unblocked_case[r]) != '0);
    assign read_turn = !last_read || !(binv_after_read && others_ready);
    assign booking_open_case[r] = can_book_i && reads_waiting && !booked_last && read_turn;

    // Grant the oldest preferred allowed pass of the cycle's kind, or the oldest allowed one
    assign oldest_other = oldest(other_set, ahead);
    assign oldest_preferred_other = oldest(other_set & prefer_other, ahead);
    assign read_preferred_open = ((read_set & prefer_read & unblocked_case[r]) != '0);
    assign other_preferred_open = ((other_set & prefer_other & unblocked_case[r]) != '0);
    assign grant_read = read_preferred_open ? oldest_preferred_read
        : (oldest_read & unblocked_case[r]);
    assign grant_other = other_preferred_open ? oldest_preferred_other
        : (oldest_other & unblocked_case[r]);
    assign grant_case[r] = booking_open_case[r] ? grant_read : grant_other;
    assign issue_any_case[r] = booking_open_case[r] || others_ready;

    // Select the data of both candidates of each kind with their one-hot picks, so that the
    // blocking term and the cycle kind only choose between them at the end. A cycle with no
    // allowed pass gives an all-zero pass, as a grant of none would.
    pipe_op_t selected_other_oldest;
    pipe_op_t selected_other_preferred;
    pipe_op_t selected_read;
    pipe_op_t selected_other;

    rl_onehot_mux #(
        .Count(Trackers),
        .T    (pipe_op_t)
    ) u_other_mux (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .select_i(oldest_other),
        .data_i  (issue_op_i),
        .data_o  (selected_other_oldest)
    );

    rl_onehot_mux #(
        .Count(Trackers),
        .T    (pipe_op_t)
    ) u_other_preferred_mux (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .select_i(oldest_preferred_other),
        .data_i  (issue_op_i),
        .data_o  (selected_other_preferred)
    );

    assign selected_read = read_preferred_open ? selected_read_preferred : selected_read_oldest;
    assign selected_other = other_preferred_open ? selected_other_preferred
        : (others_ready ? selected_other_oldest : '0);
    assign selected_case[r] = booking_open_case[r] ? selected_read : selected_other;
  end

  logic     [Trackers-1:0] allowed;
  logic                    binv_open;
  logic                    booking_open;
  pipe_op_t                issue_selected;

  assign allowed         = allowed_case[room_i] & (~is_read | {Trackers{can_book_i}});
  assign binv_open       = binv_open_case[room_i];
  assign booking_open    = booking_open_case[room_i];
  assign issue_grant     = grant_case[room_i];
  assign issue_any       = issue_any_case[room_i];
  assign issue_selected  = selected_case[room_i];
  assign ready_read      = issue_req_i & is_read & ~kept_held;
  assign ready_other     = issue_req_i & ~is_read & ~kept_held;

  // Alternate with the back-invalidation buffer when both wait
  assign binv_selected   = binv_open && (binv_turn || !issue_any);
  assign op_valid_o      = binv_open || issue_any;
  assign op_o            = binv_selected ? binv_op_i : issue_selected;
  assign binv_op_ready_o = op_ready_i && binv_selected;
  assign issue_gnt_o     = (op_ready_i && !binv_selected) ? issue_grant : '0;
  assign book_o          = op_ready_i && booking_open && !binv_selected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      booked_last     <= 1'b0;
      binv_turn       <= 1'b0;
      last_read       <= 1'b0;
      binv_after_read <= 1'b0;
    end else begin
      booked_last <= book_o;
      if (op_ready_i && op_valid_o) begin
        binv_turn <= !binv_selected && binv_op_valid_i;
      end
      if (issue_gnt_o != '0) begin
        last_read       <= op_o.books_data;
        binv_after_read <= 1'b0;
      end else if (op_ready_i && binv_selected) begin
        binv_after_read <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Waive SYNCASYNCNET because rst_ni only disables these assertions
  // verilator lint_off SYNCASYNCNET

  // Take the fresh flags only as the first cycle of a request, counted from the grants
  assert property (@(posedge clk_i) disable iff (!rst_ni) fresh == (issue_req_i & ~waiting_q))
  else $error("rl_home_issue: fresh flags differ from the requests");
  for (genvar t = 0; t < Trackers; t++) begin : gen_fresh_copies
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     issue_fresh_i[t] == {IssueFreshCopies{fresh[t]}})
    else $error("rl_home_issue: copies of the fresh flag of tracker %0d differ", t);
  end

  // Keep asking while waiting, as the urgent terms assume
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiting_q & ~issue_req_i) == '0)
  else $error("rl_home_issue: a waiting pass stopped asking before its grant");

  // Keep every copy of the registered grant equal to it
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_copy_q == {Copies{gnt_q}})
  else $error("rl_home_issue: copies of the registered grant differ from %h", gnt_q);

  // Keep every copy of the hold equal to it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   held_valid_copy_q == {Copies{held_valid}}
                   && held_domain_copy_q == {Copies{held_domain}})
  else $error("rl_home_issue: copies of the hold differ from domain %0d", held_domain);

  // Never book both data-out cycles and room, as the single search of the reads assumes
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_req_i & is_read & books_room) == '0)
  else
    $error(
        "rl_home_issue: passes %h book both data-out cycles and room",
        issue_req_i & is_read & books_room
    );

  // Keep an asking pass's domain as it was in the cycle before, as the domain copies assume
  for (genvar t = 0; t < Trackers; t++) begin : gen_domain_copies
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     issue_req_i[t] |-> issue_op_i[t].domain == domain_q[t])
    else $error("rl_home_issue: tracker %0d asks with a domain that changed a cycle ago", t);
  end

  // Never book in two adjacent cycles, and only with data-out credits
  assert property (@(posedge clk_i) disable iff (!rst_ni) book_o |=> !book_o)
  else $error("rl_home_issue: bookings in adjacent cycles");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   book_o |-> can_book_i && (issue_gnt_o != '0))
  else $error("rl_home_issue: booking without data credits");

  // Issue a pass that can place a line only with buffer room booked for it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_o && op_ready_i && op_o.books_room |-> room_i)
  else $error("rl_home_issue: pass that can place a line issued without buffer room");

  // Never issue two passes of one domain in adjacent cycles, checked against the held domain
  // and again against the issued pass itself, so a fault in the held register is seen too
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_o && op_ready_i |-> !(held_valid && (op_o.domain == held_domain)))
  else $error("rl_home_issue: two passes of domain %0d issued in adjacent cycles", op_o.domain);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_o && op_ready_i ##1 op_valid_o && op_ready_i
                   |-> op_o.domain != $past(
      op_o.domain
  ))
  else $error("rl_home_issue: pass of domain %0d issued right after one of its own", op_o.domain);

  // Spend a cycle open to bookings on a booking pass or the back-invalidation buffer
  assert property (@(posedge clk_i) disable iff (!rst_ni) booking_open && (issue_gnt_o != '0)
                   |-> op_o.books_data)
  else $error("rl_home_issue: other pass issued while a booking could issue");

  // Keep the kind of a waiting pass until it is granted, as the urgent passes' registered
  // fields rely on it
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiting_q & issue_req_i
                   & ((is_read ^ is_read_q) | (books_room ^ books_room_q))) == '0)
  else $error("rl_home_issue: a waiting pass changed its booking kind");

  // Keep the ages of the waiting passes one order, antisymmetric and transitive
  logic [Trackers-1:0] age_fault;

  always_comb begin
    for (int i = 0; i < Trackers; i++) begin
      age_fault[i] = 1'b0;
      for (int j = 0; j < Trackers; j++) begin
        if (waiting_q[i] && waiting_q[j] && i != j) begin
          if (older_q[i][j] == older_q[j][i]) age_fault[i] = 1'b1;
          if (older_q[i][j] && ((older_q[j] & waiting_q & ~older_q[i]) != '0)) age_fault[i] = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) age_fault == '0)
  else $error("rl_home_issue: ages of trackers %h do not form one order", age_fault);

  // Allow a pass as the reference does: it asks with its resources, its domain did not issue in
  // the cycle before, no older urgent pass of its domain or of its booking or room kind waits
  // (a room booking of another domain passes them when a tracker pass set the hold and every
  // urgent pass is held), and every older urgent pass that is not held or kept back lacks room
  logic [Trackers-1:0] kept_reference;
  logic [Trackers-1:0] blocked_reference;
  logic [Trackers-1:0] allowed_reference;
  logic [Trackers-1:0] ready_reference;
  logic [Trackers-1:0] ready_reference_q;
  logic [Trackers-1:0] prefer_reference;
  logic [Trackers-1:0] kind_reference;
  logic [Trackers-1:0] grant_reference;

  logic all_held_reference;

  always_comb begin
    all_held_reference = held_valid && !binv_gnt_q;
    for (int p = 0; p < Trackers; p++) begin
      if (urgent[p] && issue_op_i[p].domain != held_domain) all_held_reference = 1'b0;
    end
  end

  // Tell whether urgent pass p keeps back pass t
  function automatic logic keeps_reference(int unsigned p, int unsigned t);
    logic t_held;
    t_held = held_valid && issue_op_i[t].domain == held_domain;
    if (issue_op_i[p].domain == issue_op_i[t].domain || (is_read[p] && is_read[t])) return 1'b1;
    return books_room[p] && books_room[t] && !(all_held_reference && !t_held);
  endfunction

  always_comb begin
    for (int t = 0; t < Trackers; t++) begin
      kept_reference[t] = 1'b0;
      for (int p = 0; p < Trackers; p++) begin
        if (p != t && urgent[p] && older[p][t] && keeps_reference(p, t)) begin
          kept_reference[t] = 1'b1;
        end
      end
    end
    for (int t = 0; t < Trackers; t++) begin
      blocked_reference[t] = kept_reference[t];
      for (int p = 0; p < Trackers; p++) begin
        if (p != t && urgent[p] && older[p][t] && (room_i || !books_room[p]) && !kept_reference[p]
            && !(held_valid && issue_op_i[p].domain == held_domain)) begin
          blocked_reference[t] = 1'b1;
        end
      end
      allowed_reference[t] = issue_req_i[t] && res_ok[t] && !blocked_reference[t]
          && !(held_valid && issue_op_i[t].domain == held_domain);
      ready_reference[t] = issue_req_i[t] && !kept_reference[t];
    end
  end

  always_ff @(posedge clk_i) begin
    ready_reference_q <= rst_ni ? ready_reference : '0;
  end

  // Grant the oldest preferred allowed pass of the cycle's kind. A pass is passed over when the
  // passes of the other kind that were not kept back in the cycle before were all of its domain.
  always_comb begin
    kind_reference = booking_open ? (allowed_reference & is_read) : (allowed_reference & ~is_read);
    for (int t = 0; t < Trackers; t++) begin
      prefer_reference[t] = 1'b1;
      if ((ready_reference_q & (is_read[t] ? ~is_read_q : is_read_q)) != '0) begin
        prefer_reference[t] = 1'b0;
        for (int s = 0; s < Trackers; s++) begin
          if (ready_reference_q[s] && is_read_q[s] != is_read[t]
              && domain_q[s] != issue_op_i[t].domain) begin
            prefer_reference[t] = 1'b1;
          end
        end
      end
    end
    if ((kind_reference & prefer_reference) != '0) kind_reference &= prefer_reference;
    for (int t = 0; t < Trackers; t++) begin
      grant_reference[t] = kind_reference[t];
      for (int s = 0; s < Trackers; s++) begin
        if (s != t && kind_reference[s] && older[s][t]) grant_reference[t] = 1'b0;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((kept_held ^ kept_reference) & issue_req_i) == '0)
  else
    $error(
        "rl_home_issue: kept passes %h, expected %h",
        kept_held & issue_req_i,
        kept_reference & issue_req_i
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((kept ^ kept_reference) & issue_req_i & ~issue_held) == '0)
  else
    $error(
        "rl_home_issue: kept passes %h of the domains not held, expected %h",
        kept & issue_req_i & ~issue_held,
        kept_reference & issue_req_i & ~issue_held
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni) allowed == allowed_reference)
  else $error("rl_home_issue: allowed passes %h, expected %h", allowed, allowed_reference);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      issue_grant
  ) && issue_grant == grant_reference && issue_any == (grant_reference != '0))
  else $error("rl_home_issue: issue grant %h, expected %h", issue_grant, grant_reference);

  // Bound the wait of every pass. In the slots in which a pass has its resources and is not held,
  // the other trackers and the back-invalidation passes younger than it are granted at most
  // (N - 1) + (K + 1) times. It issues within 2 (N + K + 1) + 1 slots in which it has its
  // resources, held slots included.
  localparam int unsigned GrantBound = (Trackers - 1) + (UrgentAfter + 1);
  localparam int unsigned SlotBound = 2 * (Trackers + UrgentAfter + 1) + 1;

  int unsigned grants_seen[Trackers];
  int unsigned slots_seen[Trackers];

  // Find the passes that wait on an older urgent pass. Those cycles count toward the urgent
  // pass's own wait while it lacks its resources, and as held cycles while it is held, so they
  // are left out of the bound of the passes behind it.
  logic [Trackers-1:0] kept_back_reference;
  logic [Trackers-1:0] held_behind_reference;

  always_comb begin
    logic changed;
    logic keeps;
    logic blocks;
    kept_back_reference   = '0;
    held_behind_reference = issue_held & issue_req_i;
    changed               = urgent != '0;
    while (changed) begin
      changed = 1'b0;
      for (int p = 0; p < Trackers; p++) begin
        if (!urgent[p] || !issue_req_i[p]) continue;
        for (int t = 0; t < Trackers; t++) begin
          if (t == p || !issue_req_i[t] || !older[p][t]) continue;
          keeps  = keeps_reference(p, t);
          blocks = keeps || (issue_op_i[p].books_data && !issue_held[p]);
          if (blocks && (!res_ok[p] || kept_back_reference[p]) && !kept_back_reference[t]) begin
            kept_back_reference[t] = 1'b1;
            changed = 1'b1;
          end
          if (keeps && held_behind_reference[p] && !held_behind_reference[t]) begin
            held_behind_reference[t] = 1'b1;
            changed = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < Trackers; t++) begin
      if (!rst_ni || !issue_req_i[t] || issue_gnt_o[t]) begin
        grants_seen[t] <= 0;
        slots_seen[t]  <= 0;
      end else begin
        grants_seen[t] <= (fresh[t] ? 0 : grants_seen[t])
            + ((res_ok[t] && !kept_back_reference[t] && !held_behind_reference[t]
                && (((issue_gnt_o & ~(Trackers'(1) << t)) != '0)
                    || (binv_op_ready_o && !binv_older[t]))) ? 1 : 0);
        slots_seen[t] <= (fresh[t] ? 0 : slots_seen[t])
            + ((res_ok[t] && !kept_back_reference[t] && op_ready_i) ? 1 : 0);
      end
    end
  end

  for (genvar t = 0; t < Trackers; t++) begin : gen_bound
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     grants_seen[t] <= GrantBound && slots_seen[t] <= SlotBound)
    else
      $error(
          "rl_home_issue: tracker %0d waited %0d grants and %0d slots",
          t,
          grants_seen[t],
          slots_seen[t]
      );
  end

  // Count the intervals without room in the wait of each pass that books room: the one open when
  // it became ready or was last kept back by an older urgent pass, and one for each later fall
  // of room_i. The room-booking term of the interface specification (FLUSH_DOMAIN) allows one
  // for each of the (N - 1) + (K + 1) grants and one more.
  localparam int unsigned RoomIntervalBound = GrantBound + 1;

  logic        room_last;
  int unsigned room_intervals[Trackers];

  always_ff @(posedge clk_i) begin
    room_last <= !rst_ni || room_i;
    for (int t = 0; t < Trackers; t++) begin
      if (!rst_ni || !issue_req_i[t] || issue_gnt_o[t] || !books_room[t]) begin
        room_intervals[t] <= 0;
      end else if (fresh[t] || kept_reference[t]) begin
        room_intervals[t] <= room_i ? 0 : 1;
      end else begin
        room_intervals[t] <= room_intervals[t] + ((room_last && !room_i) ? 1 : 0);
      end
    end
  end

  for (genvar t = 0; t < Trackers; t++) begin : gen_room_bound
    assert property (@(posedge clk_i) disable iff (!rst_ni) room_intervals[t] <= RoomIntervalBound)
    else
      $error(
          "rl_home_issue: tracker %0d waited through %0d intervals without room",
          t,
          room_intervals[t]
      );
  end

  // verilator lint_on SYNCASYNCNET
`endif

`ifdef FORMAL
  // Keep the ages of the waiting passes one order
  always_comb begin
    if (rst_ni) begin
      for (int i = 0; i < Trackers; i++) begin
        for (int j = 0; j < Trackers; j++) begin
          if (i != j && waiting_q[i] && waiting_q[j]) begin
            assert (older_q[i][j] != older_q[j][i]);
            for (int k = 0; k < Trackers; k++) begin
              if (k != i && k != j && waiting_q[k] && older_q[i][j] && older_q[j][k])
                assert (older_q[i][k]);
            end
          end
        end
      end
    end
  end
`endif

endmodule
