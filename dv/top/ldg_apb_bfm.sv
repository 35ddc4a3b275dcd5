// APB4 requester; every task starts and ends at a falling clock edge
module ldg_apb_bfm (
    input  logic              clk_i,
    output ldg_pkg::apb_req_t req_o,
    input  ldg_pkg::apb_rsp_t rsp_i
);
  import ldg_pkg::*;

  int unsigned accesses = 0;
  int unsigned wait_cycles = 0;  // access-phase cycles with PREADY low, summed

  initial req_o = '0;

  task automatic access (input logic is_write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                         output logic error, input bit now);
    if (!now) @(negedge clk_i);

    // Setup phase
    req_o.psel = 1'b1;
    req_o.penable = 1'b0;
    req_o.pwrite = is_write;
    req_o.paddr = addr;
    req_o.pwdata = is_write ? wdata : '0;
    req_o.pstrb = is_write ? '1 : '0;
    req_o.pprot = 3'b000;
    @(negedge clk_i);

    // Access phase, extended while PREADY is low
    req_o.penable = 1'b1;
    forever begin
      @(posedge clk_i);
      if (rsp_i.pready) break;
      wait_cycles++;
    end
    rdata = rsp_i.prdata;
    error = rsp_i.pslverr;
    accesses++;
    @(negedge clk_i);
    req_o = '0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       output logic error, input bit now = 1'b0);
    logic [APB_DATA_W-1:0] unused;
    access (1'b1, addr, data, unused, error, now);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      output logic error, input bit now = 1'b0);
    access (1'b0, addr, '0, data, error, now);
  endtask

endmodule
