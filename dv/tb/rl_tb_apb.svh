// APB4 requester for the hypervisor's register accesses

typedef struct {
  bit                      write;
  logic [ApbAddrWidth-1:0] addr;
  logic [ApbDataWidth-1:0] data;
  int unsigned             ticket;
} apb_op_t;

typedef struct {
  logic [ApbDataWidth-1:0] rdata;
  bit                      slverr;
  int unsigned             waits;
} apb_result_t;

class rl_tb_apb;
  apb_op_t ops[$];
  apb_req_t req;
  int unsigned phase;
  int unsigned wait_cycles;

  // PREADY may stay low for any number of cycles. The limit only turns a hung
  // access into a test failure, and 0 turns it off.
  int unsigned wait_limit;

  // Every access of the register map takes at least two wait states
  int unsigned min_wait;

  // Start the next access in the cycle after PREADY, with no idle cycle
  bit back_to_back;
  int unsigned chained;

  int unsigned done;
  int unsigned next_ticket;
  apb_result_t results[int unsigned];
  logic [ApbDataWidth-1:0] rdata;
  bit slverr;
  int unsigned max_wait;
  longint unsigned total_waits;
  int unsigned accesses;

  function new();
    wait_limit = 200000;
    min_wait = 2;
    next_ticket = 0;
    reset();
  endfunction

  function void reset();
    ops.delete();
    results.delete();
    req = '0;
    phase = 0;
    wait_cycles = 0;
  endfunction

  // Queue an access; its result is kept under the ticket in next_ticket
  function void push(bit write, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data);
    next_ticket++;
    ops.push_back('{write: write, addr: addr, data: data, ticket: next_ticket});
  endfunction

  function bit finished(int unsigned ticket);
    return results.exists(ticket);
  endfunction

  function apb_result_t take(int unsigned ticket);
    apb_result_t result;
    result = results[ticket];
    results.delete(ticket);
    return result;
  endfunction

  function bit hung();
    return wait_limit != 0 && wait_cycles >= wait_limit;
  endfunction

  // Phases: 0 idle, 1 setup, 2 access
  function void step(apb_rsp_t rsp);
    case (phase)
      1: begin
        req.penable = 1'b1;
        phase = 2;
      end
      2: begin
        if (rsp.pready) begin
          if (wait_cycles < min_wait)
            tb_error($sformatf("APB 0x%0h: completed after %0d wait states, fewer than %0d",
                               req.paddr, wait_cycles, min_wait));
          rdata  = rsp.prdata;
          slverr = rsp.pslverr;
          if (tb_model != null)
            tb_model.on_register(req.pwrite, req.paddr, req.pwdata, rdata, slverr);
          if (wait_cycles > max_wait) max_wait = wait_cycles;
          total_waits += wait_cycles;
          accesses++;
          results[ops[0].ticket] = '{rdata: req.pwrite ? '0 : rsp.prdata, slverr: rsp.pslverr,
                                     waits: wait_cycles};
          wait_cycles = 0;
          void'(ops.pop_front());
          done++;
          req   = '0;
          phase = 0;
          if (back_to_back && ops.size() > 0) begin
            start_next();
            chained++;
          end
        end else begin
          wait_cycles++;
          if (wait_limit != 0 && wait_cycles == wait_limit)
            tb_error($sformatf("APB 0x%0h: PREADY low for %0d cycles", req.paddr, wait_limit));
        end
      end
      default: start_next();
    endcase
  endfunction

  // Drive the setup phase of the next queued access
  function void start_next();
    if (ops.size() == 0) return;
    req.psel = 1'b1;
    req.penable = 1'b0;
    req.pwrite = ops[0].write;
    req.paddr = ops[0].addr;
    req.pwdata = ops[0].write ? ops[0].data : '0;
    req.pstrb = ops[0].write ? 4'hf : 4'h0;
    req.pprot = 3'b000;
    phase = 1;
  endfunction
endclass
