// Hypervisor driver: register accesses and static partitions

int unsigned apb_last_waits;

task automatic apb_access(bit write, logic [ApbAddrWidth-1:0] addr, logic [31:0] data,
                          output logic [31:0] rdata, output bit error);
  int unsigned ticket;
  apb_result_t result;
  apb.push(write, addr, data);
  ticket = apb.next_ticket;
  while (!apb.finished(ticket)) begin
    tick(1);
    if (apb.hung())
      fail_now($sformatf("APB %s 0x%0h never completed", write ? "write" : "read", addr));
  end
  result = apb.take(ticket);
  rdata  = result.rdata;
  error  = result.slverr;
  apb_last_waits = result.waits;
endtask

task automatic reg_write(logic [ApbAddrWidth-1:0] addr, logic [31:0] data, output bit error);
  logic [31:0] unused;
  apb_access(1'b1, addr, data, unused, error);
endtask

task automatic reg_read(logic [ApbAddrWidth-1:0] addr, output logic [31:0] data, output bit error);
  apb_access(1'b0, addr, '0, data, error);
endtask

task automatic table_write(tbl_sel_e sel, int unsigned slot, int unsigned index,
                           int unsigned column, logic [31:0] data, output bit error);
  bit first_error;
  reg_write(RegTblIndex, tbl_index_value(sel, slot, index, column), first_error);
  reg_write(RegTblData, data, error);
  error |= first_error;
endtask

task automatic table_read(tbl_sel_e sel, int unsigned slot, int unsigned index, int unsigned column,
                          output logic [31:0] data);
  bit error;
  reg_write(RegTblIndex, tbl_index_value(sel, slot, index, column), error);
  expect_true(!error, "table read accepted");
  reg_read(RegTblData, data, error);
endtask

// Write a table entry that the test expects to be accepted
task automatic table_write_ok(tbl_sel_e sel, int unsigned slot, int unsigned index,
                              int unsigned column, logic [31:0] data, string what);
  bit error;
  table_write(sel, slot, index, column, data, error);
  expect_true(!error, $sformatf("register write accepted: %s", what));
endtask

// Give a domain one column of a few chunks in both arrays, map the listed
// logical chunks onto them and make the domain resident in its slot
task automatic setup_domain(int unsigned domain, int unsigned slot, int unsigned first_chunk,
                            int unsigned chunk_count, int unsigned column, int unsigned lchunks[$]);
  tb_info($sformatf(
          "partition: domain %0d in slot %0d owns column %0d of chunks %0d..%0d",
          domain,
          slot,
          column,
          first_chunk,
          first_chunk + chunk_count - 1
          ));
  for (int unsigned chunk = first_chunk; chunk < first_chunk + chunk_count; chunk++) begin
    table_write_ok(TblLlcOwner, 0, chunk, column, owner_value(1'b0, domain), "LLC owner");
    table_write_ok(TblSfOwner, 0, chunk, column, owner_value(1'b0, domain), "filter owner");
  end
  foreach (lchunks[index]) begin
    int unsigned pchunk;
    pchunk = first_chunk + lchunks[index] % chunk_count;
    table_write_ok(TblLlcMap, slot, lchunks[index], 0, map_value(pchunk, 0, 1'b1, domain),
                   "LLC map entry");
    table_write_ok(TblSfMap, slot, lchunks[index], 0, map_value(pchunk, 0, 1'b1, domain),
                   "filter map entry");
  end
  table_write_ok(TblCam, slot, 0, 0, cam_value(1'b1, domain), "CAM entry");
endtask

// Line address of a domain: tag above both index widths, then chunk and offset
function automatic line_addr_t tb_addr(int unsigned domain, int unsigned lchunk,
                                       int unsigned offset, int unsigned tag);
  line_addr_t addr;
  addr = '0;
  addr[OffsetBits-1:0] = OffsetBits'(offset);
  addr[OffsetBits+:LlcChunkBits] = LlcChunkBits'(lchunk);
  addr[12+:16] = 16'(tag);
  addr[36+:6] = 6'(domain);
  return addr;
endfunction
