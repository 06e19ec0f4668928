// =============================================================================
// tb_reg_bus.svh : register bus host tasks of the unit testbenches
// =============================================================================

// Included in a testbench module that declares clk, reg_req and reg_rsp

  localparam int unsigned REG_ANSWER_LIMIT = 10000;

  // A request is presented at a falling edge, so a call in the high phase of
  // the clock waits for one. The request is held until the rising edge that
  // ends the one-cycle ready, as the register file holds it, and the task
  // returns at the falling edge after that.
  task automatic reg_access(input logic write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [REG_DATA_W-1:0] wdata,
                            output logic [REG_DATA_W-1:0] rdata, output logic error);
    int unsigned wait_cycles;
    if (clk) begin
      @(negedge clk);
    end
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    wait_cycles   = 0;
    do begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > REG_ANSWER_LIMIT) begin
        $fatal(1, "register access to %h not answered in %0d cycles", addr, REG_ANSWER_LIMIT);
      end
    end while (!reg_rsp.ready);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
    @(posedge clk);
    reg_req <= '0;
    @(negedge clk);
  endtask
