// Functional coverage

// Coherence rows
localparam int unsigned CovRdSharedAloneLlc = 0;
localparam int unsigned CovRdSharedAloneMemory = 1;
localparam int unsigned CovRdSharedSharersLlc = 2;
localparam int unsigned CovRdSharedSharersMemory = 3;
localparam int unsigned CovRdSharedOwnerData = 4;
localparam int unsigned CovRdSharedOwnerLlc = 5;
localparam int unsigned CovRdSharedOwnerMemory = 6;
localparam int unsigned CovRdUniqueAloneLlc = 7;
localparam int unsigned CovRdUniqueAloneMemory = 8;
localparam int unsigned CovRdUniqueOthersData = 9;
localparam int unsigned CovRdUniqueOthersLlc = 10;
localparam int unsigned CovRdUniqueOthersMemory = 11;
localparam int unsigned CovUpgradeListed = 12;
localparam int unsigned CovUpgradeListedOthers = 13;
localparam int unsigned CovUpgradeUnlistedLlc = 14;
localparam int unsigned CovUpgradeUnlistedMemory = 15;
localparam int unsigned CovUpgradeUnlistedOthers = 16;
localparam int unsigned CovWritebackOwner = 17;
localparam int unsigned CovWritebackSnooped = 18;
localparam int unsigned CovWritebackRefused = 19;

// Error causes
localparam int unsigned CovErrNoSlot = 0;
localparam int unsigned CovErrMap = 1;
localparam int unsigned CovErrOwner = 2;
localparam int unsigned CovErrFlush = 3;
localparam int unsigned CovErrMark = 4;
localparam int unsigned CovErrDomainRange = 5;
localparam int unsigned CovErrWriteback = 8;

// Register refusals
localparam int unsigned CovRegNoRegister = 0;
localparam int unsigned CovRegReadOnly = 1;
localparam int unsigned CovRegIndexSel = 2;
localparam int unsigned CovRegIndexRange = 3;
localparam int unsigned CovRegCam = 4;
localparam int unsigned CovRegMap = 5;
localparam int unsigned CovRegOwnerDomain = 6;
localparam int unsigned CovRegOwnerOccupied = 7;
localparam int unsigned CovRegCmdFull = 8;
localparam int unsigned CovRegCmdKind = 9;
localparam int unsigned CovRegInterval = 10;
localparam int unsigned CovRegReserve = 11;

// Requests that meet
localparam int unsigned CovMeetSameLine = 0;
localparam int unsigned CovMeetBehindFill = 1;
localparam int unsigned CovMeetBehindWriteback = 2;
localparam int unsigned CovMeetSnoopWriteback = 3;
localparam int unsigned CovMeetBackInvWriteback = 4;
localparam int unsigned CovMeetBackInvUpgrade = 5;
localparam int unsigned CovMeetOwnWindow = 6;
localparam int unsigned CovMeetOtherWindow = 7;
localparam int unsigned CovMeetTableWindow = 8;
localparam int unsigned CovMeetOwnerOccupied = 9;
localparam int unsigned CovMeetCommandQueued = 10;
localparam int unsigned CovMeetCamTraffic = 11;
localparam int unsigned CovMeetIntervalLookup = 12;
localparam int unsigned CovMeetReadAfterWrite = 13;
localparam int unsigned CovMeetReissue = 14;

// Links for backpressure
localparam int unsigned CovLinkReq = 0;
localparam int unsigned CovLinkRsp = 1;
localparam int unsigned CovLinkDin = 2;
localparam int unsigned CovLinkSnp = 3;
localparam int unsigned CovLinkCmp = 4;
localparam int unsigned CovLinkDout = 5;
localparam int unsigned CovLinkAr = 6;
localparam int unsigned CovLinkAw = 7;
localparam int unsigned CovLinkW = 8;
localparam int unsigned CovLinkRInterleave = 9;

// Window kinds
localparam int unsigned CovWinLlc = 0;
localparam int unsigned CovWinLlcRelease = 1;
localparam int unsigned CovWinSf = 2;
localparam int unsigned CovWinSfRelease = 3;
localparam int unsigned CovWinFlush = 4;

covergroup cg_coherence with function sample (int unsigned code);
  row: coverpoint code {
    bins rd_shared_alone_llc = {CovRdSharedAloneLlc};
    bins rd_shared_alone_memory = {CovRdSharedAloneMemory};
    bins rd_shared_sharers_llc = {CovRdSharedSharersLlc};
    bins rd_shared_sharers_memory = {CovRdSharedSharersMemory};
    bins rd_shared_owner_data = {CovRdSharedOwnerData};
    bins rd_shared_owner_llc = {CovRdSharedOwnerLlc};
    bins rd_shared_owner_memory = {CovRdSharedOwnerMemory};
    bins rd_unique_alone_llc = {CovRdUniqueAloneLlc};
    bins rd_unique_alone_memory = {CovRdUniqueAloneMemory};
    bins rd_unique_others_data = {CovRdUniqueOthersData};
    bins rd_unique_others_llc = {CovRdUniqueOthersLlc};
    bins rd_unique_others_memory = {CovRdUniqueOthersMemory};
    bins upgrade_listed = {CovUpgradeListed};
    bins upgrade_listed_others = {CovUpgradeListedOthers};
    bins upgrade_unlisted_llc = {CovUpgradeUnlistedLlc};
    bins upgrade_unlisted_memory = {CovUpgradeUnlistedMemory};
    bins upgrade_unlisted_others = {CovUpgradeUnlistedOthers};
    bins writeback_owner = {CovWritebackOwner};
    bins writeback_snooped = {CovWritebackSnooped};
    bins writeback_refused = {CovWritebackRefused};
  }
endgroup

covergroup cg_error with function sample (int unsigned code);
  cause: coverpoint code {
    bins read_no_slot = {CovErrNoSlot};
    bins read_map_invalid = {CovErrMap};
    bins read_no_column = {CovErrOwner};
    bins read_flushing = {CovErrFlush};
    bins read_ecc_mark = {CovErrMark};
    bins read_domain_range = {CovErrDomainRange};
    bins writeback_no_slot = {CovErrWriteback + CovErrNoSlot};
    bins writeback_map_invalid = {CovErrWriteback + CovErrMap};
    bins writeback_no_column = {CovErrWriteback + CovErrOwner};
    bins writeback_ecc_mark = {CovErrWriteback + CovErrMark};
  }
endgroup

covergroup cg_snoop with function sample (int unsigned snoop_kind, int unsigned answer_kind);
  answer: coverpoint snoop_kind * 8 + answer_kind {
    bins shared_no_copy = {8 * SnpShared + 0};
    bins shared_keep = {8 * SnpShared + 1};
    bins shared_data_keep = {8 * SnpShared + 2};
    bins shared_data_drop = {8 * SnpShared + 3};
    bins shared_from_writeback = {8 * SnpShared + 4};
    bins inv_no_copy = {8 * SnpInv + 0};
    bins inv_data = {8 * SnpInv + 3};
    bins inv_from_writeback = {8 * SnpInv + 4};
    bins back_inv_no_copy = {8 * SnpBackInv + 0};
    bins back_inv_data = {8 * SnpBackInv + 3};
    bins back_inv_from_writeback = {8 * SnpBackInv + 4};
  }
endgroup

covergroup cg_llc with function sample (int unsigned code);
  outcome: coverpoint code {
    bins hit = {0};
    bins miss_free_way = {1};
    bins miss_clean_victim = {2};
    bins dirty_victim_written = {3};
  }
endgroup

covergroup cg_command with function sample (int unsigned kind_code, int unsigned status_code);
  kind: coverpoint kind_code {
    bins llc_migrate = {0};
    bins llc_release = {1};
    bins llc_release_give = {2};
    bins sf_migrate = {3};
    bins sf_release = {4};
    bins sf_release_give = {5};
    bins flush = {6};
  }
  outcome: coverpoint (kind_code >= 6 ? 2 : kind_code / 3) * 8 + status_code {
    bins llc_ok = {CmdOk};
    bins llc_rule = {CmdErrRule};
    bins llc_budget = {CmdErrBudget};
    bins llc_owner = {CmdErrOwner};
    bins llc_columns = {CmdErrColumns};
    bins sf_ok = {8 + CmdOk};
    bins sf_rule = {8 + CmdErrRule};
    bins sf_budget = {8 + CmdErrBudget};
    bins sf_owner = {8 + CmdErrOwner};
    bins sf_slot = {8 + CmdErrSlot};
    bins sf_columns = {8 + CmdErrColumns};
    bins flush_ok = {16 + CmdOk};
    bins flush_rule = {16 + CmdErrRule};
    bins flush_slot = {16 + CmdErrSlot};
  }
endgroup

covergroup cg_window with function sample (int unsigned kind_code, bit busy);
  kind: coverpoint kind_code {
    bins llc = {CovWinLlc};
    bins llc_release = {CovWinLlcRelease};
    bins sf = {CovWinSf};
    bins sf_release = {CovWinSfRelease};
    bins flush = {CovWinFlush};
  }
  traffic: coverpoint busy {
    bins quiet = {0};
    bins other_domains = {1};
  }
  kind_traffic: cross kind, traffic;
endgroup

covergroup cg_register with function sample (int unsigned code);
  cause: coverpoint code {
    bins no_register = {CovRegNoRegister};
    bins read_only = {CovRegReadOnly};
    bins index_sel = {CovRegIndexSel};
    bins index_range = {CovRegIndexRange};
    bins cam_write = {CovRegCam};
    bins map_write = {CovRegMap};
    bins owner_domain = {CovRegOwnerDomain};
    bins owner_occupied = {CovRegOwnerOccupied};
    bins command_full = {CovRegCmdFull};
    bins command_kind = {CovRegCmdKind};
    bins interval_short = {CovRegInterval};
    bins reserve_sum = {CovRegReserve};
  }
endgroup

covergroup cg_ecc with function sample (int unsigned code);
  kind: coverpoint code {
    bins tag_corrected = {RL_LLC_ERR_TAG_CORRECTED};
    bins tag_uncorrected = {RL_LLC_ERR_TAG_UNCORRECTED};
    bins sf_corrected = {RL_LLC_ERR_SF_CORRECTED};
    bins sf_uncorrected = {RL_LLC_ERR_SF_UNCORRECTED};
    bins data_corrected = {RL_LLC_ERR_DATA_CORRECTED};
    bins data_uncorrected = {RL_LLC_ERR_DATA_UNCORRECTED};
    bins poison_to_memory = {RL_LLC_ERR_POISON_TO_MEMORY};
    bins wb_non_resident = {RL_LLC_ERR_WB_NON_RESIDENT};
    bins request = {RL_LLC_ERR_REQUEST};
    bins axi_response = {RL_LLC_ERR_AXI_RESPONSE};
    bins register = {RL_LLC_ERR_REGISTER};
    bins poisoned_beat = {16};
    bins axi_read_error = {17};
    bins axi_write_error = {18};
  }
endgroup

covergroup cg_reset with function sample (bit open_requests, bit open_memory, bit open_register,
                                          bit open_window, bit repeated);
  requests: coverpoint open_requests {bins open = {1};}
  memory_port: coverpoint open_memory {bins open = {1};}
  register_port: coverpoint open_register {bins open = {1};}
  window: coverpoint open_window {bins open = {1};}
  repeated_reset: coverpoint repeated {bins again = {1};}
endgroup

covergroup cg_first_access with function sample (int unsigned code);
  kind: coverpoint code {
    bins register_first_cycle = {0};
    bins register_later = {1};
    bins request_first_credit = {2};
    bins request_later = {3};
  }
endgroup

covergroup cg_backpressure with function sample (int unsigned code);
  link: coverpoint code {
    bins request = {CovLinkReq};
    bins completion_in = {CovLinkRsp};
    bins data_in = {CovLinkDin};
    bins snoop = {CovLinkSnp};
    bins completion_out = {CovLinkCmp};
    bins data_out = {CovLinkDout};
    bins axi_ar = {CovLinkAr};
    bins axi_aw = {CovLinkAw};
    bins axi_w = {CovLinkW};
    bins axi_r_interleaved = {CovLinkRInterleave};
  }
endgroup

covergroup cg_interval with function sample (bit was_pending, bit busy);
  pending: coverpoint was_pending {
    bins clear = {0};
    bins set = {1};
  }
  lookup: coverpoint busy {
    bins idle = {0};
    bins busy = {1};
  }
endgroup

covergroup cg_meet with function sample (int unsigned code);
  meet: coverpoint code {
    bins same_line = {CovMeetSameLine};
    bins behind_fill = {CovMeetBehindFill};
    bins read_behind_writeback = {CovMeetBehindWriteback};
    bins snoop_against_writeback = {CovMeetSnoopWriteback};
    bins back_inv_against_pulled_writeback = {CovMeetBackInvWriteback};
    bins back_inv_against_upgrade = {CovMeetBackInvUpgrade};
    bins own_pass_in_window = {CovMeetOwnWindow};
    bins other_pass_in_window = {CovMeetOtherWindow};
    bins table_access_in_window = {CovMeetTableWindow};
    bins owner_write_against_allocation = {CovMeetOwnerOccupied};
    bins command_behind_command = {CovMeetCommandQueued};
    bins cam_write_with_traffic = {CovMeetCamTraffic};
    bins interval_end_with_lookup = {CovMeetIntervalLookup};
    bins read_after_write_same_line = {CovMeetReadAfterWrite};
    bins pass_reissued = {CovMeetReissue};
  }
endgroup

cg_coherence cov_coherence = new();
cg_error cov_error = new();
cg_snoop cov_snoop = new();
cg_llc cov_llc = new();
cg_command cov_command = new();
cg_window cov_window = new();
cg_register cov_register = new();
cg_ecc cov_ecc = new();
cg_reset cov_reset = new();
cg_first_access cov_first_access = new();
cg_backpressure cov_backpressure = new();
cg_interval cov_interval = new();
cg_meet cov_meet = new();

// Requests seen on the request link, by core and txn
typedef struct {
  req_op_e         op;
  line_addr_t      addr;
  int unsigned     domain;
  bit              issued;
  bit              mem_read;
  bit              snoop_shared;
  bit              snoop_inv;
  bit              core_data;
} cov_req_t;

typedef struct {
  snp_op_e    op;
  line_addr_t addr;
  bit         from_writeback;
} cov_snoop_t;

cov_req_t cov_reqs[int unsigned];
int unsigned cov_line_queue[line_addr_t][$];
cov_snoop_t cov_snoops[int unsigned];
longint unsigned cov_last_write[line_addr_t];
int unsigned cov_victims_seen;

// Register state seen at the port
logic [31:0] cov_tbl_index;
bit cov_prof_enable;
longint unsigned cov_prof_cycles;
longint unsigned cov_prof_next_cycles;
longint unsigned cov_prof_next_end;
bit cov_prof_pending;

// Credits that the block holds on its outbound links
int unsigned cov_out_credits[3];

// Activity before a reset, and what follows it
bit cov_busy_requests;
bit cov_busy_memory;
bit cov_busy_register;
bit cov_busy_window;
int unsigned cov_resets;
longint unsigned cov_since_reset;
bit cov_register_seen;
bit cov_request_seen;
longint unsigned cov_first_credit;

// Window state
bit cov_llc_window;
bit cov_sf_window;
bit cov_window_traffic;
int unsigned cov_window_domain;
bit cov_window_known;
model_cmd_t cov_window_command;
bit cov_window_tags[int unsigned];

// Flushes from their push to their result, by tag
int unsigned cov_flush_domain[int unsigned];
bit cov_flush_traffic[int unsigned];

// R beats of one burst
bit cov_r_open;
axi_id_t cov_r_id;

function automatic void cov_clear();
  cov_reqs.delete();
  cov_line_queue.delete();
  cov_snoops.delete();
  cov_last_write.delete();
  cov_tbl_index = '0;
  cov_prof_enable = 1'b0;
  cov_prof_cycles = 64'h100000;
  cov_prof_next_cycles = 64'h100000;
  cov_prof_pending = 1'b0;
  cov_out_credits = '{0, 0, 0};
  cov_since_reset = 0;
  cov_register_seen = 1'b0;
  cov_request_seen = 1'b0;
  cov_first_credit = 0;
  cov_llc_window = 1'b0;
  cov_sf_window = 1'b0;
  cov_window_known = 1'b0;
  cov_window_tags.delete();
  cov_flush_domain.delete();
  cov_flush_traffic.delete();
  cov_r_open = 1'b0;
endfunction

// Sample the activity that a reset cuts
always @(negedge rst_ni) begin
  if (env_ready) begin
    cov_reset.sample(cov_busy_requests, cov_busy_memory, cov_busy_register, cov_busy_window,
                     cov_resets > 0);
    cov_resets++;
    cov_busy_requests = 1'b0;
    cov_busy_memory = 1'b0;
    cov_busy_register = 1'b0;
    cov_busy_window = 1'b0;
    cov_clear();
  end
end

function automatic int unsigned cov_key(int unsigned core, int unsigned txn);
  return core * 256 + txn;
endfunction

// Oldest open MIGRATE of one array that has had no window yet. A rejected
// command whose result is still unread can be taken for the running one.
function automatic bit cov_running(bit sf, output model_cmd_t command, output int unsigned tag);
  int unsigned best;
  bit found;
  found = 1'b0;
  best = 0;
  foreach (model.cmds[number]) begin
    int unsigned age;
    age = (model.cmd_tag + 256 - number) % 256;
    if (model.cmds[number].kind == CmdFlushDomain || model.cmds[number].sf != sf) continue;
    if (cov_window_tags.exists(number)) continue;
    if (!found || age > best) begin
      best = age;
      command = model.cmds[number];
      tag = number;
      found = 1'b1;
    end
  end
  return found;
endfunction

// Head request of a line
function automatic bit cov_head(line_addr_t addr, output int unsigned key);
  if (!cov_line_queue.exists(addr) || cov_line_queue[addr].size() == 0) return 1'b0;
  key = cov_line_queue[addr][0];
  return cov_reqs.exists(key);
endfunction

function automatic void cov_close(int unsigned key);
  line_addr_t addr;
  if (!cov_reqs.exists(key)) return;
  addr = cov_reqs[key].addr;
  cov_reqs.delete(key);
  if (!cov_line_queue.exists(addr)) return;
  for (int index = 0; index < cov_line_queue[addr].size(); index++) begin
    if (cov_line_queue[addr][index] == key) begin
      cov_line_queue[addr].delete(index);
      break;
    end
  end
  if (cov_line_queue[addr].size() == 0) cov_line_queue.delete(addr);
endfunction

// Row of the coherence table that a data grant or GRANT completes
function automatic int unsigned cov_row(cov_req_t record, bit dataless, mesi_e state);
  bit memory;
  memory = record.mem_read;
  if (dataless) return record.snoop_inv ? CovUpgradeListedOthers : CovUpgradeListed;
  case (record.op)
    ReqRdShared: begin
      if (record.snoop_shared)
        return record.core_data ? CovRdSharedOwnerData :
            memory ? CovRdSharedOwnerMemory : CovRdSharedOwnerLlc;
      if (state == MesiE) return memory ? CovRdSharedAloneMemory : CovRdSharedAloneLlc;
      return memory ? CovRdSharedSharersMemory : CovRdSharedSharersLlc;
    end
    ReqRdUnique: begin
      if (record.snoop_inv)
        return record.core_data ? CovRdUniqueOthersData :
            memory ? CovRdUniqueOthersMemory : CovRdUniqueOthersLlc;
      return memory ? CovRdUniqueAloneMemory : CovRdUniqueAloneLlc;
    end
    default: begin
      if (record.snoop_inv) return CovUpgradeUnlistedOthers;
      return memory ? CovUpgradeUnlistedMemory : CovUpgradeUnlistedLlc;
    end
  endcase
endfunction

// Cause of an ERROR, from the tables that the model mirrors
function automatic int unsigned cov_error_cause(cov_req_t record);
  int unsigned slot;
  int unsigned base;
  model_map_t llc;
  model_map_t sf;
  base = record.op == ReqWriteback ? CovErrWriteback : 0;
  if (record.domain >= NumDomains) return record.op == ReqWriteback ? base + CovErrNoSlot :
      CovErrDomainRange;
  if (!model.slot_of(record.domain, slot)) return base + CovErrNoSlot;
  llc = model.llc_entry(slot, model.llc_lchunk(record.addr));
  sf  = model.sf_entry(slot, model.sf_lchunk(record.addr));
  if (!llc.valid || !sf.valid) return base + CovErrMap;
  if (model.llc_columns(record.domain, llc.chunk) == 0 ||
      model.sf_columns(record.domain, sf.chunk) == 0)
    return base + CovErrOwner;
  if (record.op != ReqWriteback) begin
    foreach (model.cmds[tag])
    if (model.cmds[tag].kind == CmdFlushDomain && model.cmds[tag].domain == record.domain)
      return CovErrFlush;
  end
  return base + CovErrMark;
endfunction

// LLC outcome of a read served without snoops. The model counts a fill in its set
// when the fill pass issues, which can be after the first data beat.
function automatic void cov_sample_llc(cov_req_t record, bit fill_ahead);
  int unsigned set;
  int unsigned dirty;
  model_set_t accounting;
  if (!record.mem_read) begin
    cov_llc.sample(0);
    return;
  end
  if (!model.llc_set_of(record.domain, record.addr, set)) return;
  if (!model.sets.exists(record.domain) || !model.sets[record.domain].exists(set)) return;
  accounting = model.sets[record.domain][set];
  if (accounting.placements + fill_ahead <= accounting.free_ways) begin
    cov_llc.sample(1);
    return;
  end

  // Count dirty lines only in small partitions, because the walk is linear
  dirty = 0;
  if (model.dirty_llc.exists(record.domain)) begin
    int unsigned lines[line_addr_t];
    if (model.dirty_llc[record.domain].size() > 4096) return;
    lines = model.dirty_llc[record.domain];
    foreach (lines[line]) begin
      int unsigned other;
      if (model.llc_set_of(record.domain, line, other) && other == set) dirty++;
    end
  end
  if (dirty == 0) cov_llc.sample(2);
endfunction

// Mesh link events
function automatic void cov_mesh();
  int unsigned key;
  int unsigned head;
  cov_req_t record;

  // Requests in arrival order
  if (req_valid_i) begin
    line_addr_t addr;
    addr = req_flit_i.addr;
    key = cov_key(int'(req_flit_i.core), int'(req_flit_i.txn));
    if (cov_head(addr, head)) begin
      cov_meet.sample(CovMeetSameLine);
      if (cov_reqs[head].mem_read) cov_meet.sample(CovMeetBehindFill);
      if (cov_reqs[head].op == ReqWriteback && req_flit_i.op != ReqWriteback)
        cov_meet.sample(CovMeetBehindWriteback);
    end
    cov_reqs[key] = '{
        op: req_op_e'(req_flit_i.op),
        addr: addr,
        domain: int'(req_flit_i.domain),
        issued: 1'b0,
        mem_read: 1'b0,
        snoop_shared: 1'b0,
        snoop_inv: 1'b0,
        core_data: 1'b0
    };
    cov_line_queue[addr].push_back(key);
    if (!cov_request_seen) begin
      cov_request_seen = 1'b1;
      cov_first_access.sample(tb_cycle <= cov_first_credit + 2 ? 2 : 3);
    end
  end

  // Snoops, charged to the head request of their line
  if (snp_valid_o) begin
    int unsigned core;
    bit from_writeback;
    core = int'(snp_flit_o.core);
    from_writeback = 1'b0;
    if (core < cores.size() && cores[core].wbuf.exists(snp_flit_o.addr)) begin
      if (snp_flit_o.op != SnpBackInv && !cores[core].wbuf[snp_flit_o.addr].snooped)
        cov_meet.sample(CovMeetSnoopWriteback);
      if (snp_flit_o.op == SnpBackInv && cores[core].wbuf[snp_flit_o.addr].pulled)
        cov_meet.sample(CovMeetBackInvWriteback);
      from_writeback = !cores[core].wbuf[snp_flit_o.addr].snooped;
    end
    if (snp_flit_o.op == SnpBackInv && core < cores.size()) begin
      core_txn_t open_txns[int unsigned];
      open_txns = cores[core].txns;
      foreach (open_txns[number])
      if (open_txns[number].addr == snp_flit_o.addr && open_txns[number].op == ReqUpgrade)
        cov_meet.sample(CovMeetBackInvUpgrade);
    end
    cov_snoops[cov_key(core, int'(snp_flit_o.home_id))] = '{
        op: snp_op_e'(snp_flit_o.op),
        addr: snp_flit_o.addr,
        from_writeback: from_writeback
    };
    if (snp_flit_o.op != SnpBackInv && cov_head(snp_flit_o.addr, head)) begin
      if (snp_flit_o.op == SnpShared) cov_reqs[head].snoop_shared = 1'b1;
      else cov_reqs[head].snoop_inv = 1'b1;
    end
  end

  // Snoop answers
  if (rsp_valid_i && rsp_flit_i.op != RspCompAck) begin
    cov_snoop_t snoop;
    int unsigned answer;
    key = cov_key(int'(rsp_flit_i.core), int'(rsp_flit_i.home_id));
    if (cov_snoops.exists(key)) begin
      snoop = cov_snoops[key];
      cov_snoops.delete(key);
      case (rsp_flit_i.op)
        RspNoCopy: answer = 0;
        RspShared: answer = 1;
        default:   answer = rsp_flit_i.keep_shared ? 2 : 3;
      endcase
      if (rsp_flit_i.op == RspData && snoop.from_writeback) answer = 4;
      cov_snoop.sample(int'(snoop.op), answer);
      if (rsp_flit_i.op == RspData && snoop.op != SnpBackInv && cov_head(snoop.addr, head))
        cov_reqs[head].core_data = 1'b1;
    end
  end

  // Completions
  if (cmp_valid_o) begin
    key = cov_key(int'(cmp_flit_o.core), int'(cmp_flit_o.txn));
    if (cov_reqs.exists(key)) begin
      record = cov_reqs[key];
      case (cmp_flit_o.op)
        CmpGrant: begin
          cov_coherence.sample(cov_row(record, 1'b1, MesiM));
          cov_close(key);
        end
        CmpWbDone: begin
          bit snooped;
          snooped = 1'b0;
          if (int'(cmp_flit_o.core) < cores.size() &&
              cores[cmp_flit_o.core].wbuf.exists(record.addr))
            snooped = cores[cmp_flit_o.core].wbuf[record.addr].snooped;
          cov_coherence.sample(snooped ? CovWritebackSnooped : CovWritebackOwner);
          cov_close(key);
        end
        CmpError: begin
          if (record.op == ReqWriteback) cov_coherence.sample(CovWritebackRefused);
          cov_error.sample(cov_error_cause(record));
          cov_close(key);
        end
        default: ;
      endcase
    end
  end

  // Read grants with data
  if (dout_valid_o && dout_flit_o.beat == 1'b0) begin
    key = cov_key(int'(dout_flit_o.core), int'(dout_flit_o.txn));
    if (cov_reqs.exists(key)) begin
      record = cov_reqs[key];
      cov_coherence.sample(cov_row(record, 1'b0, mesi_e'(dout_flit_o.state)));
      if (!record.snoop_shared && !record.snoop_inv)
        cov_sample_llc(record, model.fill_ahead(int'(dout_flit_o.core), int'(dout_flit_o.txn),
                                                record.addr));
      cov_close(key);
    end
    if (dout_flit_o.poison) cov_ecc.sample(16);
  end

  // Dirty victims that the model counted
  if (model.victims_checked != cov_victims_seen) begin
    cov_victims_seen = model.victims_checked;
    cov_llc.sample(3);
  end
endfunction

// Memory port events
function automatic void cov_memory();
  int unsigned head;
  if (axi_req_o.ar_valid && axi_rsp_i.ar_ready) begin
    line_addr_t addr;
    addr = axi_req_o.ar.addr[PaWidth-1:LineOffsetWidth];
    if (cov_head(addr, head)) cov_reqs[head].mem_read = 1'b1;
    if (cov_last_write.exists(addr) && tb_cycle - cov_last_write[addr] < 256)
      cov_meet.sample(CovMeetReadAfterWrite);
  end
  if (axi_req_o.aw_valid && axi_rsp_i.aw_ready)
    cov_last_write[axi_req_o.aw.addr[PaWidth-1:LineOffsetWidth]] = tb_cycle;
  if (axi_req_o.ar_valid && !axi_rsp_i.ar_ready) cov_backpressure.sample(CovLinkAr);
  if (axi_req_o.aw_valid && !axi_rsp_i.aw_ready) cov_backpressure.sample(CovLinkAw);
  if (axi_req_o.w_valid && !axi_rsp_i.w_ready) cov_backpressure.sample(CovLinkW);
  if (axi_rsp_i.r_valid && axi_req_o.r_ready) begin
    if (cov_r_open && axi_rsp_i.r.id != cov_r_id) cov_backpressure.sample(CovLinkRInterleave);
    cov_r_open = !axi_rsp_i.r.last;
    cov_r_id = axi_rsp_i.r.id;
    if (axi_rsp_i.r.resp != AxiRespOkay) cov_ecc.sample(17);
  end
  if (axi_rsp_i.b_valid && axi_req_o.b_ready && axi_rsp_i.b.resp != AxiRespOkay)
    cov_ecc.sample(18);
endfunction

// Credits and links that hold a sender back
function automatic void cov_links();
  bit wants[3];
  bit open;
  wants = '{0, 0, 0};
  foreach (cores[index]) begin
    if (cores[index].req_q.size() > 0) wants[0] = 1'b1;
    if (cores[index].rsp_q.size() > 0) wants[1] = 1'b1;
    if (cores[index].din_q.size() > 0) wants[2] = 1'b1;
  end
  if (wants[0] && mesh.req_credits == 0) cov_backpressure.sample(CovLinkReq);
  if (wants[1] && mesh.rsp_credits == 0) cov_backpressure.sample(CovLinkRsp);
  if (wants[2] && mesh.din_credits == 0) cov_backpressure.sample(CovLinkDin);

  open = cov_reqs.size() > 0;
  if (open && cov_out_credits[0] == 0) cov_backpressure.sample(CovLinkSnp);
  if (open && cov_out_credits[1] == 0) cov_backpressure.sample(CovLinkCmp);
  if (open && cov_out_credits[2] < 2) cov_backpressure.sample(CovLinkDout);
  cov_out_credits[0] += int'(snp_credit_i) - int'(snp_valid_o);
  cov_out_credits[1] += int'(cmp_credit_i) - int'(cmp_valid_o);
  cov_out_credits[2] += int'(dout_credit_i) - int'(dout_valid_o);
endfunction

// Pipeline issues and migration windows
function automatic void cov_windows();
  model_cmd_t command;
  int unsigned tag;
  bit closed;
  closed = obs_o.llc_blocks_closed || obs_o.sf_blocks_closed;

  if (closed && !(cov_llc_window || cov_sf_window)) begin
    cov_window_traffic = 1'b0;
    cov_window_known = cov_running(obs_o.sf_blocks_closed, command, tag);
    cov_window_domain = cov_window_known ? command.domain : 0;
    if (cov_window_known) begin
      cov_window_tags[tag] = 1'b1;
      cov_window_command = command;
    end
  end
  if (obs_o.issue_valid && obs_o.issue_first) begin
    int unsigned key;
    key = cov_key(int'(obs_o.issue_core), int'(obs_o.issue_txn));
    if (cov_reqs.exists(key)) begin
      if (cov_reqs[key].issued) cov_meet.sample(CovMeetReissue);
      cov_reqs[key].issued = 1'b1;
    end
    foreach (cov_flush_domain[tag])
    if (int'(obs_o.issue_domain) != cov_flush_domain[tag]) cov_flush_traffic[tag] = 1'b1;
    if (closed && cov_window_known) begin
      if (int'(obs_o.issue_domain) == cov_window_domain) cov_meet.sample(CovMeetOwnWindow);
      else begin
        cov_meet.sample(CovMeetOtherWindow);
        cov_window_traffic = 1'b1;
      end
    end
  end

  // Sample each window as it ends
  if ((cov_llc_window && !obs_o.llc_blocks_closed) || (cov_sf_window && !obs_o.sf_blocks_closed))
  begin
    bit sf;
    sf = cov_sf_window && !obs_o.sf_blocks_closed;
    if (cov_window_known) begin
      int unsigned kind;
      bit release_src;
      release_src = cov_window_command.kind == CmdMigrateRelease;
      if (sf) kind = release_src ? CovWinSfRelease : CovWinSf;
      else kind = release_src ? CovWinLlcRelease : CovWinLlc;
      cov_window.sample(kind, cov_window_traffic);
    end
  end
  cov_llc_window = obs_o.llc_blocks_closed;
  cov_sf_window  = obs_o.sf_blocks_closed;
endfunction

function automatic bit cov_read_only(logic [31:0] offset);
  if (offset <= RL_LLC_CFG_BUFFERS_OFFSET && offset[1:0] == 2'b00) return 1'b1;
  if (offset == RL_LLC_STATUS_OFFSET || offset == RL_LLC_HOLD_OFFSET) return 1'b1;
  if (offset == RL_LLC_CMD_STATUS_OFFSET || offset == RL_LLC_CMD_RESULT_OFFSET) return 1'b1;
  if (offset == RL_LLC_PROF_STATUS_OFFSET) return 1'b1;
  if (offset >= RL_LLC_ERR_COUNT_OFFSET(0) && offset < RL_LLC_ERR_COUNT_OFFSET(11) &&
      offset[3:0] != 4'h0 && offset[1:0] == 2'b00)
    return 1'b1;
  if (offset >= RL_LLC_SNAP_OFFSET(0, 0) && offset < RL_LLC_SNAP_OFFSET(NumDomains, 0) &&
      offset[5:0] < 6'(4 * RL_LLC_SNAP_COUNTERS) && offset[1:0] == 2'b00)
    return 1'b1;
  return 1'b0;
endfunction

// Cause of a refused register access
function automatic int unsigned cov_refusal(logic [31:0] offset, bit write, logic [31:0] data);
  if (!write) return CovRegNoRegister;
  case (offset)
    RL_LLC_TBL_INDEX_OFFSET: return data[2:0] > 3'd4 ? CovRegIndexSel : CovRegIndexRange;
    RL_LLC_TBL_DATA_OFFSET: begin
      case (cov_tbl_index[2:0])
        3'd0: return CovRegCam;
        3'd1, 3'd2: return CovRegMap;
        default:
        return !data[6] && int'(data[5:0]) >= NumDomains ? CovRegOwnerDomain : CovRegOwnerOccupied;
      endcase
    end
    RL_LLC_CMD_CTRL_OFFSET: return data[1:0] == 2'd3 ? CovRegCmdKind : CovRegCmdFull;
    RL_LLC_PROF_INTERVAL_OFFSET: return CovRegInterval;
    default: ;
  endcase
  if (offset >= RL_LLC_RESERVE_OFFSET(0) && offset < RL_LLC_RESERVE_OFFSET(NumDomains))
    return CovRegReserve;
  return cov_read_only(offset) ? CovRegReadOnly : CovRegNoRegister;
endfunction

// Register port events, at the cycle that completes an access
function automatic void cov_register_port();
  logic [31:0] offset;
  logic [31:0] data;
  bit write;
  bit done;
  done = apb_req_i.psel && apb_req_i.penable && apb_rsp_o.pready;
  if (apb_req_i.psel && !cov_register_seen) begin
    cov_register_seen = 1'b1;
    cov_first_access.sample(cov_since_reset <= 1 ? 0 : 1);
  end
  if (!done) return;
  offset = 32'(apb_req_i.paddr);
  write = apb_req_i.pwrite;
  data = apb_req_i.pwdata;

  if ((offset == RL_LLC_TBL_INDEX_OFFSET || offset == RL_LLC_TBL_DATA_OFFSET) &&
      (obs_o.llc_blocks_closed || obs_o.sf_blocks_closed))
    cov_meet.sample(CovMeetTableWindow);
  if (write && offset == RL_LLC_TBL_INDEX_OFFSET) cov_tbl_index = data;

  if (apb_rsp_o.pslverr) begin
    int unsigned cause;
    cause = cov_refusal(offset, write, data);
    cov_register.sample(cause);
    if (cause == CovRegOwnerOccupied) cov_meet.sample(CovMeetOwnerOccupied);
    return;
  end

  // Accepted writes
  if (write) begin
    case (offset)
      RL_LLC_TBL_DATA_OFFSET:
      if (cov_tbl_index[2:0] == 3'd0 && cov_reqs.size() > 0) cov_meet.sample(CovMeetCamTraffic);
      RL_LLC_CMD_CTRL_OFFSET: begin
        if (model.cmds.size() > 0) cov_meet.sample(CovMeetCommandQueued);
        if (data[1:0] == 2'(CmdFlushDomain)) begin
          cov_flush_domain[model.cmd_tag] = int'(data[13:8]);
          cov_flush_traffic[model.cmd_tag] = 1'b0;
        end
      end
      RL_LLC_PROF_CTRL_OFFSET: begin
        if (data[0] && !cov_prof_enable) begin
          cov_prof_cycles = cov_prof_next_cycles;
          cov_prof_next_end = tb_cycle + cov_prof_cycles;
        end
        cov_prof_enable = data[0];
      end
      RL_LLC_PROF_INTERVAL_OFFSET: begin
        cov_prof_next_cycles = 64'(data);
        if (!cov_prof_enable) cov_prof_cycles = cov_prof_next_cycles;
      end
      RL_LLC_IRQ_STATUS_OFFSET: if (data[RL_LLC_IRQ_PROF_INTERVAL_SHIFT]) cov_prof_pending = 1'b0;
      default: ;
    endcase
    return;
  end

  // Reads of command results and error logs
  if (offset == RL_LLC_CMD_RESULT_OFFSET && apb_rsp_o.prdata[31]) begin
    int unsigned tag;
    int unsigned kind;
    model_cmd_t command;
    tag = int'(apb_rsp_o.prdata[23:16]);
    cov_window_tags.delete(tag);
    if (model.cmds.exists(tag)) begin
      command = model.cmds[tag];
      if (command.kind == CmdFlushDomain) kind = 6;
      else if (command.kind == CmdMigrate) kind = command.sf ? 3 : 0;
      else kind = (command.sf ? 4 : 1) + (command.free_src ? 0 : 1);
      cov_command.sample(kind, int'(apb_rsp_o.prdata[2:0]));
    end
    if (cov_flush_domain.exists(tag)) begin
      if (apb_rsp_o.prdata[2:0] == CmdOk) cov_window.sample(CovWinFlush, cov_flush_traffic[tag]);
      cov_flush_domain.delete(tag);
      cov_flush_traffic.delete(tag);
    end
  end
  if (offset >= RL_LLC_ERR_COUNT_OFFSET(0) && offset < RL_LLC_ERR_COUNT_OFFSET(11) &&
      offset[3:0] == 4'h0 && apb_rsp_o.prdata[15:0] != 16'd0)
    cov_ecc.sample(int'((offset - RL_LLC_ERR_COUNT_OFFSET(0)) / RL_LLC_ERR_STRIDE));
endfunction

// Interval ends, timed from the enable as the timer runs
function automatic void cov_intervals();
  if (!cov_prof_enable || tb_cycle < cov_prof_next_end) return;
  cov_interval.sample(cov_prof_pending, obs_o.issue_valid);
  if (obs_o.issue_valid) cov_meet.sample(CovMeetIntervalLookup);
  cov_prof_pending = 1'b1;
  cov_prof_cycles = cov_prof_next_cycles;
  cov_prof_next_end = tb_cycle + cov_prof_cycles;
endfunction

always @(negedge clk_i) begin
  if (env_ready && reset_seen && rst_ni && !finished) begin
    if (cov_first_credit == 0 && req_credit_o) cov_first_credit = tb_cycle;
    cov_mesh();
    cov_memory();
    cov_links();
    cov_windows();
    cov_register_port();
    cov_intervals();
    cov_since_reset++;

    cov_busy_requests = cov_reqs.size() > 0;
    cov_busy_memory = memory.rd_jobs.size() > 0 || memory.wr_jobs.size() > 0;
    cov_busy_register = apb_req_i.psel;
    cov_busy_window = obs_o.llc_blocks_closed || obs_o.sf_blocks_closed;
  end
end
