// APB4 requester for the hypervisor's register accesses

typedef struct {
  bit                      write;
  logic [ApbAddrWidth-1:0] addr;
  logic [ApbDataWidth-1:0] data;
} apb_op_t;

class rl_tb_apb;
  apb_op_t ops[$];
  apb_req_t req;
  int unsigned phase;
  int unsigned wait_cycles;
  int unsigned wait_limit;

  int unsigned done;
  logic [ApbDataWidth-1:0] rdata;
  bit slverr;
  int unsigned max_wait;

  function new();
    wait_limit = 20000;
    reset();
  endfunction

  function void reset();
    ops.delete();
    req = '0;
    phase = 0;
    wait_cycles = 0;
  endfunction

  function void push(bit write, logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data);
    ops.push_back('{write: write, addr: addr, data: data});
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
          if (wait_cycles == 0)
            tb_error($sformatf("APB 0x%0h: completed without a wait state", req.paddr));
          rdata  = rsp.prdata;
          slverr = rsp.pslverr;
          if (tb_model != null) tb_model.on_register(req.pwrite, req.paddr, req.pwdata, rdata, slverr);
          if (wait_cycles > max_wait) max_wait = wait_cycles;
          wait_cycles = 0;
          void'(ops.pop_front());
          done++;
          req   = '0;
          phase = 0;
        end else begin
          wait_cycles++;
          if (wait_cycles == wait_limit)
            tb_error($sformatf("APB 0x%0h: PREADY low for %0d cycles", req.paddr, wait_limit));
        end
      end
      default: begin
        if (ops.size() > 0) begin
          req.psel = 1'b1;
          req.penable = 1'b0;
          req.pwrite = ops[0].write;
          req.paddr = ops[0].addr;
          req.pwdata = ops[0].write ? ops[0].data : '0;
          req.pstrb = ops[0].write ? 4'hf : 4'h0;
          req.pprot = 3'b000;
          phase = 1;
        end
      end
    endcase
  endfunction
endclass
