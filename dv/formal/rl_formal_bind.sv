// Proof properties checked in simulation

bind rl_migrate rl_check_window #(
    .Cfg(Cfg)
) u_check_window (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .frame_count_i(frame_count_i),
    .op_i         (mig_op_o)
);

bind rl_llc_top rl_check_own #(
    .Cfg(Cfg)
) u_check_own (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .llc_owner_i (u_tag_pipe.u_xlate.g_array[0].owner_q),
    .sf_owner_i  (u_tag_pipe.u_xlate.g_array[1].owner_q),
    .cmd_taken_i (cmd_valid && cmd_ready),
    .cmd_i       (cmd),
    .cmd_done_i  (cmd_done),
    .cmd_status_i(cmd_status),
    .lookup_valid_i(u_tag_pipe.u_xlate.p2_valid_q && u_tag_pipe.u_xlate.p2_slot_hit_q),
    .lookup_mapped_i(u_tag_pipe.u_xlate.p2_map_valid),
    .lookup_columns_i({u_tag_pipe.u_xlate.p2_columns[1], u_tag_pipe.u_xlate.p2_columns[0]}),
    .lookup_closing_i(u_tag_pipe.u_xlate.p2_closing),
    .rules_kept_i(tb_top.software_rules_kept)
);

bind rl_migrate rl_check_moves #(
    .Cfg(Cfg)
) u_check_moves (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start_i     (window_start),
    .slot_taken_i(window_slot_taken),
    .done_i      (window_done),
    .sf_i        (window_sf_q),
    .sweep_i     (window_sweep_q),
    .release_i   (window_release_q),
    .lchunk_i    (cmd_q.lchunk),
    .src_chunk_i (window_src_chunk_q),
    .src_column_i(window_src_column_q),
    .dst_chunk_i (window_dst_chunk_q),
    .dst_column_i(window_dst_column_q),
    .op_i        (window_op),
    .row_valid_i (mig_row_valid_i),
    .row_i       (mig_row_i),
    .line_valid_i(mig_line_valid_i),
    .line_i      (mig_line_i),
    .write_line_i(mig_line_o),
    .write_row_i (mig_wrow_o),
    .evb_push_i  (evb_push),
    .evb_addr_i  (evb_push_addr),
    .binv_push_i (mig_push_valid_o),
    .binv_i      (mig_push_o)
);

bind rl_repl rl_check_repl #(
    .Sets    (Sets),
    .Columns (Columns),
    .PlruBits(PlruBits)
) u_check_repl (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .init_active_i (init_active),
    .init_set_i    (init_set),
    .write_valid_i (write_valid),
    .write_set_i   (p5_set),
    .touch_column_i(touch_column),
    .write_row_i   (write_row),
    .pick_valid_i  (p4_valid),
    .pick_set_i    (p4_set),
    .pick_row_i    (p4_row_bypassed)
);

bind rl_home_issue rl_check_issue #(
    .Trackers   (Trackers),
    .UrgentAfter(UrgentAfter)
) u_check_issue (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .issue_req_i    (issue_req_i),
    .issue_op_i     (issue_op_i),
    .issue_gnt_i    (issue_gnt_o),
    .binv_op_valid_i(binv_op_valid_i),
    .binv_op_ready_i(binv_op_ready_o),
    .op_valid_i     (op_valid_o),
    .op_ready_i     (op_ready_i),
    .room_i         (room_i),
    .op_i           (op_o),
    .can_book_i     ({Trackers{can_book_i}}),
    .book_i         (book_o),
    .waiting_i      (waiting_q),
    .older_q_i      (older_q),
    .older_i        (older),
    .overtaken_i    (overtaken_q),
    .urgent_q_i     (urgent_q),
    .urgent_i       (urgent),
    .binv_waiting_i (binv_waiting_q),
    .binv_older_q_i (binv_older_q),
    .is_read_q_i    (is_read_q),
    .books_room_q_i (books_room_q),
    .held_valid_i   (held_valid),
    .held_domain_i  (held_domain)
);
