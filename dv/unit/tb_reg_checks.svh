// =============================================================================
// tb_reg_checks.svh : checked register accesses of the unit testbenches
// =============================================================================

// Included after tb_reg_bus.svh in a module that declares check(condition, what)

  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] data,
                           input logic expect_error, input string what);
    logic [REG_DATA_W-1:0] unused;
    logic                  error;
    reg_access(1'b1, addr, data, unused, error);
    check(error == expect_error, $sformatf("%s: write 0x%04h error %0d", what, addr, error));
  endtask

  task automatic reg_read(input logic [REG_ADDR_W-1:0] addr, output logic [REG_DATA_W-1:0] data);
    logic error;
    reg_access(1'b0, addr, '0, data, error);
    check(!error, $sformatf("read 0x%04h answered with an error", addr));
  endtask

  task automatic read_expect(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] data,
                             input string what);
    logic [REG_DATA_W-1:0] value;
    reg_read(addr, value);
    check(value == data, $sformatf("%s: read 0x%04h = 0x%08h, expected 0x%08h", what, addr, value,
                                   data));
  endtask

  // Reads every interval cycles until the bits under mask match, at most limit
  // times, and returns the last word read
  task automatic reg_poll(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] mask,
                          input logic [REG_DATA_W-1:0] match, input int unsigned interval,
                          input int unsigned limit, input string what,
                          output logic [REG_DATA_W-1:0] data);
    int unsigned polls;
    polls = 0;
    do begin
      repeat (interval) @(negedge clk);
      reg_read(addr, data);
      polls++;
    end while (((data & mask) != match) && (polls < limit));
    check((data & mask) == match, $sformatf("%s: read 0x%04h = 0x%08h after %0d polls", what, addr,
                                            data, polls));
  endtask
