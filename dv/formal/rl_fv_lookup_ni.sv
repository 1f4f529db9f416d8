// Lookup-path non-interference harness

module rl_fv_lookup_ni
  import rl_pkg::*;
#(
    parameter rl_cfg_t Cfg = RlCfgProof,
    parameter bit WithData = 1'b1,
    parameter bit FixedTables = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Table setup, the same in both copies
    input logic    setup_done_i,
    input mig_op_t setup_op_i,

    // Passes at P0
    input logic                a_valid_i,
    input pipe_op_t            a_op_i,
    input logic     [1:0]      b_valid_i,
    input pipe_op_t [1:0]      b_op_i,

    // Filter and buffer answers at P4
    input pipe_lookup_t       a_outside_i,
    input pipe_lookup_t [1:0] b_outside_i,

    // Line-buffer data at P5
    input line_t       a_data_i,
    input line_t [1:0] b_data_i,

    // Status for a testbench
    output logic       init_done_o,
    output logic       setup_o,
    output logic [1:0] a_hit_o,
    output logic [1:0] a_line_o
);

  localparam int unsigned Copies = 2;
  localparam int unsigned Ways = Cfg.LlcWays;
  localparam int unsigned OffsetWidth = offset_width(Cfg);
  localparam int unsigned ChunkWidth = llc_chunk_width(Cfg);
  localparam int unsigned SetWidth = llc_set_width(Cfg);
  localparam domain_id_t DomainA = '0;
  localparam domain_id_t DomainB = domain_id_t'(1);
  localparam int unsigned FixedOps = 10;

  // Narrow tags to two bits and line data to one byte to keep the proof short
  localparam int unsigned AddrBits = SetWidth + 2;
  localparam int unsigned DataBits = 8;

`ifdef FORMAL
  // Hold reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  always_comb assume (rst_ni == !init_q);
`endif

  function automatic logic writes_allowed(res_status_e status);
    return !(status inside {ResClosed, ResNoWay, ResNoBuffer, ResErrSlot, ResErrMap, ResErrOwner,
                            ResErrPoison, ResErrClosing});
  endfunction

  // Fixed layout: A and B share chunk 0 of both arrays with one column each, and each maps its
  // logical chunk 0 there
  function automatic mig_op_t fixed_op(logic [3:0] index);
    mig_op_t op;
    op = '0;
    if (index < 4'd4) begin
      op.valid          = 1'b1;
      op.kind           = MigOwnerWrite;
      op.block_a.sf     = index[1];
      op.block_a.column = column_idx_t'(index[0]);
      op.owner_a        = '{free: 1'b0, domain: index[0] ? DomainB : DomainA};
    end else begin
      op.tbl.valid = 1'b1;
      op.tbl.write = 1'b1;
      op.tbl.slot  = slot_id_t'(index[0]);
      if (index < 4'd8) begin
        op.tbl.sel   = index[1] ? TblSfMap : TblLlcMap;
        op.tbl.wdata = 16'({index[0] ? DomainB : DomainA,
                            map_entry_t'{valid: 1'b1, group: '0, pchunk: '0}});
      end else begin
        op.tbl.sel   = TblCam;
        op.tbl.wdata = 16'(cam_entry_t'{valid: 1'b1, domain: index[0] ? DomainB : DomainA});
      end
    end
    return op;
  endfunction

  // Frame count and setup phase
  logic [2:0]        frame_q;
  logic              setup_q;
  logic [3:0]        setup_index_q;
  logic [Copies-1:0] init_done;
  logic [Copies-1:0] bubble_hold;
  logic [Copies-1:0] op_ready;
  logic [Copies-1:0] room;
  logic              a_take;
  mig_op_t           setup_op;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q       <= '0;
      setup_q       <= 1'b1;
      setup_index_q <= '0;
    end else begin
      frame_q <= frame_q + 3'd1;
      if (setup_q && (&init_done)) begin
        setup_index_q <= setup_index_q + 4'd1;
        if (FixedTables ? (setup_index_q == 4'(FixedOps - 1)) : setup_done_i) begin
          setup_q <= 1'b0;
        end
      end
    end
  end

  assign setup_op = !(setup_q && (&init_done)) ? '0
      : (FixedTables ? fixed_op(setup_index_q) : setup_op_i);

`ifdef FORMAL
  // Take owner writes and register-port table accesses only
  always_comb begin
    assume (setup_op_i.kind inside {MigNone, MigOwnerWrite});
    assume (setup_op_i.valid == (setup_op_i.kind == MigOwnerWrite));
    assume (!setup_op_i.valid || !setup_op_i.tbl.valid);
  end
`endif

  for (genvar copy = 0; copy < Copies; copy++) begin : g_ready
    assign op_ready[copy] = init_done[copy] && !setup_q && (frame_q != 3'(MigrationSlot))
        && !bubble_hold[copy];
  end

  // Give A's pass to both copies in one slot, or nothing. A pass that can place a line waits for
  // write-queue room in each copy, as the home makes it wait.
  assign a_take = a_valid_i && (&op_ready) && (!a_op_i.books_room || (&room));

`ifdef FORMAL
  // Clear the fields that the lookup only carries, and keep the filter answers in range
  function automatic logic narrow_op(pipe_op_t op);
    return ((op.addr >> AddrBits) == '0)
        && (!FixedTables || (op.addr[OffsetWidth+:ChunkWidth] == '0))
        && (op.id == '0) && (op.txn == '0) && (32'(op.core) < Cfg.NumCores)
        && ((op.flags & ~8'h0b) == '0) && (op.books_room == pass_books_room(op.kind, op.req));
  endfunction

  function automatic logic narrow_outside(pipe_lookup_t lookup);
    return (lookup.sf_victim_addr == '0) && ((lookup.sf_hit_sharers >> Cfg.NumCores) == '0)
        && ((lookup.sf_victim_sharers >> Cfg.NumCores) == '0)
        && (32'(lookup.sf_hit_way) < Cfg.SfWays) && (32'(lookup.sf_victim_way) < Cfg.SfWays);
  endfunction

  // Keep A in its domain, B out of it, and every operation narrow
  always_comb begin
    assume (a_op_i.domain == DomainA);
    assume (narrow_op(a_op_i));
    assume (narrow_outside(a_outside_i));
    assume ((a_data_i >> DataBits) == '0);
    for (int copy = 0; copy < Copies; copy++) begin
      assume (b_op_i[copy].domain != DomainA);
      assume (narrow_op(b_op_i[copy]));
      assume (narrow_outside(b_outside_i[copy]));
      assume ((b_data_i[copy] >> DataBits) == '0);
    end
  end
`endif

  // Observations of each copy
  logic         [Copies-1:0] p4_a;
  pipe_lookup_t [Copies-1:0] p4_lookup;
  pipe_action_t [Copies-1:0] p4_action;
  logic         [Copies-1:0] p7_a;
  logic         [Copies-1:0] p7_read;
  line_t        [Copies-1:0] p7_line;
  logic         [Copies-1:0] p7_poison;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    pipe_op_t p0_op;
    pipe_op_t p1_op;
    pipe_op_t p2_op;
    pipe_op_t p3_op;
    pipe_op_t p4_op;
    pipe_op_t p5_op;
    logic     p1_a;
    logic     p2_a;
    logic     p3_a;
    logic     p4_a_q;
    logic     p5_a;

    // Form the pass of this copy
    always_comb begin
      p0_op = a_take ? a_op_i : b_op_i[copy];
      p0_op.valid = a_take || (!a_valid_i && b_valid_i[copy] && op_ready[copy]
                               && (!b_op_i[copy].books_room || room[copy]));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        p1_op  <= '0;
        p2_op  <= '0;
        p3_op  <= '0;
        p4_op  <= '0;
        p5_op  <= '0;
        p1_a   <= 1'b0;
        p2_a   <= 1'b0;
        p3_a   <= 1'b0;
        p4_a_q <= 1'b0;
        p5_a   <= 1'b0;
      end else begin
        p1_op  <= p0_op;
        p2_op  <= p1_op;
        p3_op  <= p2_op;
        p4_op  <= p3_op;
        p5_op  <= p4_op;
        p1_a   <= a_take;
        p2_a   <= p1_a;
        p3_a   <= p2_a;
        p4_a_q <= p3_a;
        p5_a   <= p4_a_q;
      end
    end

    // Translation (P1 to P3)
    chunk_idx_t                      p2_llc_pchunk;
    chunk_idx_t                      p2_sf_pchunk;
    xlate_res_t                      p3_res;
    xlate_res_t                      p4_res;
    occ_set_t                        llc_occ_set;
    logic                            xlate_init_done;
    tbl_rsp_t                        tbl_rsp;
    owner_entry_t [  MaxColumns-1:0] owner_query_row;
    cam_entry_t   [Cfg.NumSlots-1:0] cam_entries;
    logic                            llc_blocks_closed;
    logic                            sf_blocks_closed;

    rl_xlate #(
        .Cfg(Cfg)
    ) u_xlate (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .init_done_o        (xlate_init_done),
        .p1_valid_i         (p1_op.valid),
        .p1_domain_i        (p1_op.domain),
        .p1_llc_lchunk_i    (chunk_idx_t'(p1_op.addr[OffsetWidth+:ChunkWidth])),
        .p1_sf_lchunk_i     (chunk_idx_t'(p1_op.addr[OffsetWidth+:sf_chunk_width(Cfg)])),
        .p2_llc_pchunk_o    (p2_llc_pchunk),
        .p2_sf_pchunk_o     (p2_sf_pchunk),
        .p3_res_o           (p3_res),
        .p1_mig_op_i        (setup_op),
        .tbl_rsp_o          (tbl_rsp),
        .llc_occ_set_i      (llc_occ_set),
        .sf_occ_set_i       ('0),
        .owner_query_sf_i   (1'b0),
        .owner_query_chunk_i('0),
        .owner_query_row_o  (owner_query_row),
        .cam_entries_o      (cam_entries),
        .llc_blocks_closed_o(llc_blocks_closed),
        .sf_blocks_closed_o (sf_blocks_closed)
    );

    // Physical set (P2) and stage copies
    set_idx_t p2_set;
    set_idx_t p3_set;
    set_idx_t p4_set;
    set_idx_t p5_set;

    assign p2_set = set_idx_t'({p2_llc_pchunk[ChunkWidth-1:0], p2_op.addr[OffsetWidth-1:0]});

    always_ff @(posedge clk_i) begin
      p3_set <= p2_set;
      p4_set <= p3_set;
      p5_set <= p4_set;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        p4_res <= '0;
      end else begin
        p4_res <= p3_res;
      end
    end

    // LLC tags and replacement
    pipe_lookup_t lookup;
    pipe_action_t action;
    pipe_lookup_t p5_lookup;
    pipe_action_t p5_action;
    logic         p5_allow;
    logic         p4_allow;
    mig_row_t     mig_row;
    logic         llc_init_done;
    err_event_t   err_tag;

    rl_tag_pipe_llc #(
        .Cfg(Cfg)
    ) u_llc (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .init_done_o      (llc_init_done),
        .p2_read_i        (p2_op.valid),
        .p2_lookup_i      (p2_op.valid),
        .p2_set_i         (p2_set),
        .p4_lookup_i      (p4_op.valid),
        .p4_domain_i      (p4_op.domain),
        .p4_addr_i        (p4_op.addr),
        .p4_columns_i     (p4_res.llc_columns),
        .p4_mig_i         ('0),
        .p4_hit_o         (lookup.llc_hit),
        .p4_hit_way_o     (lookup.llc_hit_way),
        .p4_hit_dirty_o   (lookup.llc_hit_dirty),
        .p4_victim_ok_o   (lookup.llc_victim_ok),
        .p4_victim_way_o  (lookup.llc_victim_way),
        .p4_victim_valid_o(lookup.llc_victim_valid),
        .p4_victim_dirty_o(lookup.llc_victim_dirty),
        .p4_victim_addr_o (lookup.llc_victim_addr),
        .p4_marked_o      (lookup.llc_marked),
        .p4_mig_row_o     (mig_row),
        .p5_action_i      (p5_action),
        .p5_allow_i       (p5_allow),
        .occ_set_o        (llc_occ_set),
        .err_o            (err_tag)
    );

    assign init_done[copy] = xlate_init_done && llc_init_done;

    // Lookup at P4, with the filter and buffers from outside
    pipe_lookup_t outside;
    logic         p5_push;

    assign outside = p4_a_q ? a_outside_i : b_outside_i[copy];

    always_comb begin
      lookup.err_no_slot = !p4_res.slot_hit;
      lookup.err_map = p4_res.slot_hit && !(p4_res.llc_map_valid && p4_res.sf_map_valid);
      lookup.llc_unowned = p4_res.llc_columns == '0;
      lookup.sf_unowned = p4_res.sf_columns == '0;
      lookup.llc_closed = |p4_res.llc_closed;
      lookup.sf_closed = |p4_res.sf_closed;
      lookup.domain_closed = p4_res.domain_closed;
      lookup.group = p4_res.group;
      lookup.slot = p4_res.slot;
      lookup.sf_marked = outside.sf_marked;
      lookup.sf_hit = outside.sf_hit;
      lookup.sf_hit_way = outside.sf_hit_way;
      lookup.sf_hit_excl = outside.sf_hit_excl;
      lookup.sf_hit_sharers = outside.sf_hit_sharers;
      lookup.sf_victim_ok = outside.sf_victim_ok;
      lookup.sf_victim_way = outside.sf_victim_way;
      lookup.sf_victim_valid = outside.sf_victim_valid;
      lookup.sf_victim_excl = outside.sf_victim_excl;
      lookup.sf_victim_addr = outside.sf_victim_addr;
      lookup.sf_victim_sharers = outside.sf_victim_sharers;
      lookup.binv_avail = outside.binv_avail;
    end

    rl_pipe_decode #(
        .Cfg(Cfg)
    ) u_decode (
        .op_i    (p4_op),
        .lookup_i(lookup),
        .action_o(action)
    );

    assign p4_allow = p4_op.valid && writes_allowed(action.status);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        p5_lookup <= '0;
        p5_action <= '0;
        p5_allow  <= 1'b0;
      end else begin
        p5_lookup <= lookup;
        p5_action <= action;
        p5_allow  <= p4_allow;
      end
    end

    // Data access at P5
    logic     data_read;
    logic     data_write;
    way_idx_t read_way;
    way_idx_t write_way;
    line_t    write_line;
    logic     p6_a;
    logic     p6_read;

    assign data_read = p5_allow && (p5_action.data_read_core || p5_action.victim_wb);
    assign data_write = p5_allow && p5_action.data_write;
    assign read_way = p5_action.victim_wb ? p5_lookup.llc_victim_way : p5_lookup.llc_hit_way;
    assign write_way = (p5_action.llc_way_sel == WaySelVictim) ? p5_lookup.llc_victim_way
        : p5_lookup.llc_hit_way;
    assign write_line = p5_a ? a_data_i : b_data_i[copy];
    assign p5_push = data_read && data_write;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        p6_a       <= 1'b0;
        p6_read    <= 1'b0;
        p7_a[copy] <= 1'b0;
        p7_read[copy] <= 1'b0;
      end else begin
        p6_a       <= p5_a;
        p6_read    <= data_read;
        p7_a[copy] <= p6_a;
        p7_read[copy] <= p6_read;
      end
    end

    if (WithData) begin : g_data
      logic                   bubble_req;
      logic                   bubble_q;
      logic                   data_valid;
      logic                   data_corrected;
      logic                   wq_done_valid;
      home_id_t               wq_done_id;
      logic                   room_one;
      logic                   room_two;
      logic [            2:0] booked_count;

      assign booked_count = 3'(p1_op.valid && p1_op.books_room)
          + 3'(p2_op.valid && p2_op.books_room) + 3'(p3_op.valid && p3_op.books_room)
          + 3'(p4_op.valid && p4_op.books_room);

      rl_data_array #(
          .Cfg(Cfg)
      ) u_data (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .rd_valid_i     (data_read),
          .rd_core_i      (data_read && p5_action.data_read_core),
          .rd_take_i      (1'b0),
          .rd_set_i       (p5_set),
          .rd_way_i       (read_way),
          .wr_valid_i     (data_write),
          .wr_queue_i     (p5_push),
          .wr_set_i       (p5_set),
          .wr_way_i       (write_way),
          .wr_data_i      (write_line),
          .wr_poison_i    (p5_op.flags[PopFlagPoison]),
          .wr_tracked_i   (data_write),
          .wr_id_i        (p5_op.id),
          .booked_i       (booked_count),
          .wq_free_o      (),
          .room_one_o     (room_one),
          .room_two_o     (room_two),
          .rd_valid_o     (data_valid),
          .rd_data_o      (p7_line[copy]),
          .rd_poison_o    (p7_poison[copy]),
          .rd_corrected_o (data_corrected),
          .bubble_req_o   (bubble_req),
          .wq_done_valid_o(wq_done_valid),
          .wq_done_id_o   (wq_done_id)
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bubble_q <= 1'b0;
        end else begin
          bubble_q <= bubble_req;
        end
      end

      assign bubble_hold[copy] = bubble_q;
      assign room[copy] = (p1_op.valid && p1_op.books_room) ? room_two : room_one;
    end else begin : g_no_data
      assign bubble_hold[copy] = 1'b0;
      assign room[copy] = 1'b1;
      assign p7_line[copy] = '0;
      assign p7_poison[copy] = 1'b0;
    end

    assign p4_a[copy] = p4_a_q;
    assign p4_lookup[copy] = lookup;
    assign p4_action[copy] = action;
  end

`ifdef FORMAL
  // Reach a hit, a victim and a returned line of domain A
  cover property (@(posedge clk_i) rst_ni && p4_a[0] && p4_lookup[0].llc_hit);
  cover property (@(posedge clk_i) rst_ni && p4_a[0] && p4_action[0].victim_wb);
  cover property (@(posedge clk_i) rst_ni && p7_a[0] && p7_read[0] && (p7_line[0] != '0));
`endif

`ifdef FORMAL
  // Lemmas: once the sweeps end, both copies hold the same tables, and A's share of the tag and
  // replacement arrays and A's replacement state are the same in both. The bounded proof takes
  // each as proved at the earlier steps, which keeps the later steps short.
  localparam int unsigned Sets = Cfg.LlcSets;
  localparam int unsigned Columns = llc_columns(Cfg);
  localparam int unsigned TagEntryWidth = llc_entry_width(Cfg);
  localparam int unsigned TagCodeWidth =
      TagEntryWidth + rl_secded_pkg::secded_check_width(TagEntryWidth);
  localparam int unsigned PlruBits = Cfg.ColumnWays - 1;

  logic tables_alike;
  logic arrays_alike;

  always_comb begin
    tables_alike = (g_copy[0].u_xlate.cam_q == g_copy[1].u_xlate.cam_q)
        && (g_copy[0].u_xlate.closing_q == g_copy[1].u_xlate.closing_q);
    for (int chunk = 0; chunk < llc_chunks(Cfg); chunk++) begin
      tables_alike &= (g_copy[0].u_xlate.g_array[0].owner_q[chunk]
                       == g_copy[1].u_xlate.g_array[0].owner_q[chunk])
          && (g_copy[0].u_xlate.g_array[0].closed_q[chunk]
              == g_copy[1].u_xlate.g_array[0].closed_q[chunk]);
    end
    for (int chunk = 0; chunk < sf_chunks(Cfg); chunk++) begin
      tables_alike &= (g_copy[0].u_xlate.g_array[1].owner_q[chunk]
                       == g_copy[1].u_xlate.g_array[1].owner_q[chunk])
          && (g_copy[0].u_xlate.g_array[1].closed_q[chunk]
              == g_copy[1].u_xlate.g_array[1].closed_q[chunk]);
    end
    for (int entry = 0; entry < Cfg.NumSlots * llc_chunks(Cfg); entry++) begin
      tables_alike &= g_copy[0].u_xlate.g_array[0].u_map_ram.g_behavioral.memory[entry]
          == g_copy[1].u_xlate.g_array[0].u_map_ram.g_behavioral.memory[entry];
    end
    for (int entry = 0; entry < Cfg.NumSlots * sf_chunks(Cfg); entry++) begin
      tables_alike &= g_copy[0].u_xlate.g_array[1].u_map_ram.g_behavioral.memory[entry]
          == g_copy[1].u_xlate.g_array[1].u_map_ram.g_behavioral.memory[entry];
    end
  end

  localparam int unsigned ColumnTagBits = Cfg.ColumnWays * TagCodeWidth;

  logic [Ways*TagCodeWidth-1:0] tag_rows [Copies][Sets];
  logic [Columns*PlruBits-1:0]  plru_rows[Copies][Sets];

  for (genvar copy = 0; copy < Copies; copy++) begin : g_rows
    for (genvar set = 0; set < Sets; set++) begin : g_set
      assign tag_rows[copy][set]  = g_copy[copy].u_llc.u_tag_ram.g_behavioral.memory[set];
      assign plru_rows[copy][set] = g_copy[copy].u_llc.u_repl.u_plru_ram.g_behavioral.memory[set];
    end
  end

  always_comb begin
    arrays_alike = (g_copy[0].u_llc.u_repl.lfsr_q[DomainA]
                    == g_copy[1].u_llc.u_repl.lfsr_q[DomainA])
        && (g_copy[0].u_llc.mark_q[DomainA] == g_copy[1].u_llc.mark_q[DomainA]);
    for (int set = 0; set < Sets; set++) begin
      for (int column = 0; column < Columns; column++) begin
        owner_entry_t owner;
        owner = g_copy[0].u_xlate.g_array[0].owner_q[set>>OffsetWidth][column];
        if (!owner.free && (owner.domain == DomainA)) begin
          arrays_alike &= (tag_rows[0][set][column*ColumnTagBits+:ColumnTagBits]
                           == tag_rows[1][set][column*ColumnTagBits+:ColumnTagBits])
              && (plru_rows[0][set][column*PlruBits+:PlruBits]
                  == plru_rows[1][set][column*PlruBits+:PlruBits]);
        end
      end
    end
  end

  // With the data array, A's valid lines also hold the same data in both copies, read through the
  // write queue as a read would see it
  logic lines_alike;

  if (WithData) begin : g_line_lemma
    localparam int unsigned LineCodeWidth =
        WordsPerLine * (WordWidth + rl_secded_pkg::secded_check_width(WordWidth));

    typedef logic [LineCodeWidth-1:0] line_code_t;

    line_code_t stored[Copies][Ways][Sets];
    line_code_t latest[Copies][Ways][Sets];

    for (genvar copy = 0; copy < Copies; copy++) begin : g_latest
      for (genvar way = 0; way < Ways; way++) begin : g_way
        for (genvar set = 0; set < Sets; set++) begin : g_set
          assign stored[copy][way][set] =
              g_copy[copy].g_data.u_data.g_bank[way].u_bank.g_behavioral.memory[set];
        end
      end

      always_comb begin
        for (int way = 0; way < Ways; way++) begin
          for (int set = 0; set < Sets; set++) begin
            latest[copy][way][set] = stored[copy][way][set];
            for (int entry = 0; entry < Cfg.WqEntries; entry++) begin
              if (g_copy[copy].g_data.u_data.entry_valid_q[entry]
                  && (32'(g_copy[copy].g_data.u_data.queue_q[entry].set) == set)
                  && (32'(g_copy[copy].g_data.u_data.queue_q[entry].way) == way)) begin
                latest[copy][way][set] = g_copy[copy].g_data.u_data.queue_q[entry].code;
              end
            end
          end
        end
      end
    end

    always_comb begin
      lines_alike = 1'b1;
      for (int set = 0; set < Sets; set++) begin
        for (int way = 0; way < Ways; way++) begin
          owner_entry_t owner;
          logic         valid;
          owner = g_copy[0].u_xlate.g_array[0].owner_q[set>>OffsetWidth][way/Cfg.ColumnWays];
          valid = tag_rows[0][set][way*TagCodeWidth+TagEntryWidth-1];
          if (!owner.free && (owner.domain == DomainA) && valid) begin
            lines_alike &= (latest[0][way][set] == latest[1][way][set]);
          end
        end
      end
    end
  end else begin : g_no_line_lemma
    assign lines_alike = 1'b1;
  end

  assert property (@(posedge clk_i) !rst_ni || !(&init_done) ||
                   (tables_alike && arrays_alike && lines_alike));
`endif

  assign init_done_o = &init_done;
  assign setup_o = setup_q;
  assign a_hit_o = {p4_a[1] && p4_lookup[1].llc_hit, p4_a[0] && p4_lookup[0].llc_hit};
  assign a_line_o = {p7_a[1] && p7_read[1], p7_a[0] && p7_read[0]};

  rl_check_lookup_ni u_check (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .p4_a_i    (p4_a),
      .lookup_i  (p4_lookup),
      .action_i  (p4_action),
      .p7_a_i    (p7_a),
      .p7_read_i (p7_read),
      .p7_line_i (p7_line),
      .p7_poison_i(p7_poison)
  );

endmodule
