// =============================================================================
// tb_fp.sv : FP32 arithmetic against SoftFloat vectors
// =============================================================================

module tb_fp;

  import sgb_pkg::*;

  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned CYCLE_LIMIT = 2_000_000;
  localparam int unsigned VALID_PERCENT = 90;
  localparam int SEED_TB = 7;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Vectors
  // ===========================================================================

  typedef struct packed {
    logic      sub;
    fp32_t     a;
    fp32_t     b;
    fp32_t     result;
    fp_flags_t flags;
  } add_vec_t;

  typedef struct packed {
    fp32_t     a;
    bf16_t     b;
    fp32_t     result;
    fp_flags_t flags;
  } mul_vec_t;

  typedef struct packed {
    bf16_t     a;
    fp32_t     b;
    fp32_t     c;
    fp32_t     result;
    fp_flags_t flags;
  } fma_vec_t;

  typedef struct packed {
    logic [63:0] value;
    logic        is_signed;
    logic        wide;
    logic [5:0]  frac;
    fp32_t       result;
  } fix_vec_t;

  typedef struct packed {
    fp32_t a;
    fp32_t b;
    logic  lt;
  } lt_vec_t;

  add_vec_t add_vec[$];
  mul_vec_t mul_vec[$];
  fma_vec_t fma_vec[$];
  fix_vec_t fix_vec[$];
  lt_vec_t  lt_vec [$];

  task automatic open_file(input string name, output int fd);
    fd = $fopen(name, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", name);
    end
  endtask

  task automatic load_vectors();
    int                 fd;
    int unsigned        f0;
    int unsigned        f1;
    int unsigned        f2;
    int unsigned        f3;
    int unsigned        f4;
    logic        [63:0] wide_value;
    add_vec_t           add_item;
    mul_vec_t           mul_item;
    fma_vec_t           fma_item;
    fix_vec_t           fix_item;
    lt_vec_t            lt_item;

    open_file("add.vec", fd);
    while ($fscanf(
        fd, "%h %h %h %h %h", f0, f1, f2, f3, f4
    ) == 5) begin
      add_item = '{sub: f0[0], a: f1, b: f2, result: f3, flags: f4[4:0]};
      add_vec.push_back(add_item);
    end
    $fclose(fd);

    open_file("mul.vec", fd);
    while ($fscanf(
        fd, "%h %h %h %h", f0, f1, f2, f3
    ) == 4) begin
      mul_item = '{a: f0, b: f1[15:0], result: f2, flags: f3[4:0]};
      mul_vec.push_back(mul_item);
    end
    $fclose(fd);

    open_file("fma.vec", fd);
    while ($fscanf(
        fd, "%h %h %h %h %h", f0, f1, f2, f3, f4
    ) == 5) begin
      fma_item = '{a: f0[15:0], b: f1, c: f2, result: f3, flags: f4[4:0]};
      fma_vec.push_back(fma_item);
    end
    $fclose(fd);

    open_file("fix.vec", fd);
    while ($fscanf(
        fd, "%h %h %h %h %h", wide_value, f1, f2, f3, f4
    ) == 5) begin
      fix_item = '{
          value: wide_value,
          is_signed: f1[0],
          wide: f2[0],
          frac: f3[5:0],
          result: f4
      };
      fix_vec.push_back(fix_item);
    end
    $fclose(fd);

    open_file("lt.vec", fd);
    while ($fscanf(
        fd, "%h %h %h", f0, f1, f2
    ) == 3) begin
      lt_item = '{a: f0, b: f1, lt: f2[0]};
      lt_vec.push_back(lt_item);
    end
    $fclose(fd);

    $display("vectors: add %0d, mul %0d, fma %0d, fix %0d, lt %0d", add_vec.size(), mul_vec.size(),
             fma_vec.size(), fix_vec.size(), lt_vec.size());
    if (add_vec.size() == 0 || mul_vec.size() == 0 || fma_vec.size() == 0
        || fix_vec.size() == 0 || lt_vec.size() == 0) begin
      $fatal(1, "a vector file is empty");
    end
  endtask

  // ===========================================================================
  // Units under test
  // ===========================================================================

  logic      add_valid_in;
  add_vec_t  add_in;
  logic      add_valid_out;
  fp32_t     add_result;
  fp_flags_t add_flags;

  logic      mul_valid_in;
  mul_vec_t  mul_in;
  logic      mul_valid_out;
  fp32_t     mul_result;
  fp_flags_t mul_flags;

  logic      fma_valid_in;
  fma_vec_t  fma_in;
  logic      fma_valid_out;
  fp32_t     fma_result;
  fp_flags_t fma_flags;

  logic      fix_valid_in;
  fix_vec_t  fix_in;
  logic      fix_valid_out;
  fp32_t     fix_result;

  lt_vec_t   lt_in;
  logic      lt_out;

  sgb_fp_add u_add (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (add_valid_in),
      .a_i     (add_in.a),
      .b_i     (add_in.b),
      .sub_i   (add_in.sub),
      .valid_o (add_valid_out),
      .result_o(add_result),
      .flags_o (add_flags)
  );

  sgb_fp_mul_bf16 u_mul (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (mul_valid_in),
      .a_i     (mul_in.a),
      .b_i     (mul_in.b),
      .valid_o (mul_valid_out),
      .result_o(mul_result),
      .flags_o (mul_flags)
  );

  sgb_fp_fma_bf16 u_fma (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (fma_valid_in),
      .a_i     (fma_in.a),
      .b_i     (fma_in.b),
      .c_i     (fma_in.c),
      .valid_o (fma_valid_out),
      .result_o(fma_result),
      .flags_o (fma_flags)
  );

  sgb_fp_from_fixed u_fix (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid_i (fix_valid_in),
      .value_i (fix_in.value),
      .signed_i(fix_in.is_signed),
      .wide_i  (fix_in.wide),
      .frac_i  (fix_in.frac),
      .valid_o (fix_valid_out),
      .result_o(fix_result)
  );

  sgb_fp_lt_total u_lt (
      .a_i (lt_in.a),
      .b_i (lt_in.b),
      .lt_o(lt_out)
  );

  // ===========================================================================
  // Scoreboards
  // ===========================================================================

  int unsigned cycle;
  int unsigned errors;
  int unsigned add_sent, mul_sent, fma_sent, fix_sent, lt_done;
  int unsigned add_seen, mul_seen, fma_seen, fix_seen;

  typedef struct {
    int unsigned index;
    int unsigned cycle;
  } pending_t;

  pending_t add_pending[$];
  pending_t mul_pending[$];
  pending_t fma_pending[$];
  pending_t fix_pending[$];

  function automatic void report(string unit, int unsigned index, string detail);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("MISMATCH %s vector %0d: %s", unit, index, detail);
    end
  endfunction

  function automatic bit coin();
    return ($urandom_range(99) < VALID_PERCENT);
  endfunction

  // Check outputs and drive the next inputs away from the sampling edge
  always @(negedge clk) begin
    if (rst_n) begin
      pending_t entry;
      cycle++;

      // Adder
      if (add_valid_out) begin
        entry = add_pending.pop_front();
        if (cycle != entry.cycle + 2) begin
          report("add", entry.index, "latency");
        end
        if (add_result !== add_vec[entry.index].result || add_flags !== add_vec[entry.index].flags) begin
          report("add", entry.index, $sformatf(
                 "%08x %s %08x = %08x/%02x, expected %08x/%02x",
                 add_vec[entry.index].a,
                 add_vec[entry.index].sub ? "-" : "+",
                 add_vec[entry.index].b,
                 add_result,
                 add_flags,
                 add_vec[entry.index].result,
                 add_vec[entry.index].flags
                 ));
        end
        add_seen++;
      end
      add_valid_in = 1'b0;
      if (add_sent < add_vec.size() && coin()) begin
        add_in       = add_vec[add_sent];
        add_valid_in = 1'b1;
        add_pending.push_back('{index: add_sent, cycle: cycle});
        add_sent++;
      end else begin
        add_in.a = $urandom();
        add_in.b = $urandom();
      end

      // Multiplier
      if (mul_valid_out) begin
        entry = mul_pending.pop_front();
        if (cycle != entry.cycle + 2) begin
          report("mul", entry.index, "latency");
        end
        if (mul_result !== mul_vec[entry.index].result || mul_flags !== mul_vec[entry.index].flags) begin
          report("mul", entry.index, $sformatf(
                 "%08x * %04x = %08x/%02x, expected %08x/%02x",
                 mul_vec[entry.index].a,
                 mul_vec[entry.index].b,
                 mul_result,
                 mul_flags,
                 mul_vec[entry.index].result,
                 mul_vec[entry.index].flags
                 ));
        end
        mul_seen++;
      end
      mul_valid_in = 1'b0;
      if (mul_sent < mul_vec.size() && coin()) begin
        mul_in       = mul_vec[mul_sent];
        mul_valid_in = 1'b1;
        mul_pending.push_back('{index: mul_sent, cycle: cycle});
        mul_sent++;
      end

      // Fused multiply-add
      if (fma_valid_out) begin
        entry = fma_pending.pop_front();
        if (cycle != entry.cycle + 3) begin
          report("fma", entry.index, "latency");
        end
        if (fma_result !== fma_vec[entry.index].result || fma_flags !== fma_vec[entry.index].flags) begin
          report("fma", entry.index, $sformatf(
                 "%04x * %08x + %08x = %08x/%02x, expected %08x/%02x",
                 fma_vec[entry.index].a,
                 fma_vec[entry.index].b,
                 fma_vec[entry.index].c,
                 fma_result,
                 fma_flags,
                 fma_vec[entry.index].result,
                 fma_vec[entry.index].flags
                 ));
        end
        fma_seen++;
      end
      fma_valid_in = 1'b0;
      if (fma_sent < fma_vec.size() && coin()) begin
        fma_in       = fma_vec[fma_sent];
        fma_valid_in = 1'b1;
        fma_pending.push_back('{index: fma_sent, cycle: cycle});
        fma_sent++;
      end

      // Fixed-point conversion
      if (fix_valid_out) begin
        entry = fix_pending.pop_front();
        if (cycle != entry.cycle + 2) begin
          report("fix", entry.index, "latency");
        end
        if (fix_result !== fix_vec[entry.index].result) begin
          report("fix", entry.index, $sformatf(
                 "%016x s%0d w%0d f%0d = %08x, expected %08x",
                 fix_vec[entry.index].value,
                 fix_vec[entry.index].is_signed,
                 fix_vec[entry.index].wide,
                 fix_vec[entry.index].frac,
                 fix_result,
                 fix_vec[entry.index].result
                 ));
        end
        fix_seen++;
      end
      fix_valid_in = 1'b0;
      if (fix_sent < fix_vec.size() && coin()) begin
        fix_in       = fix_vec[fix_sent];
        fix_valid_in = 1'b1;
        fix_pending.push_back('{index: fix_sent, cycle: cycle});
        fix_sent++;
      end

      // Total order, combinational
      if (lt_done < lt_vec.size()) begin
        lt_in = lt_vec[lt_done];
        #1;
        if (lt_out !== lt_vec[lt_done].lt) begin
          report("lt", lt_done, $sformatf(
                 "%08x < %08x = %0d, expected %0d",
                 lt_vec[lt_done].a,
                 lt_vec[lt_done].b,
                 lt_out,
                 lt_vec[lt_done].lt
                 ));
        end
        lt_done++;
      end
    end
  end

  // Reset values of the valid outputs
  int unsigned reset_checks;

  always @(negedge clk) begin
    if (!rst_n) begin
      reset_checks++;
      if (add_valid_out || mul_valid_out || fma_valid_out || fix_valid_out) begin
        report("reset", reset_checks, $sformatf(
               "valid out in reset: add %0d, mul %0d, fma %0d, fix %0d",
               add_valid_out,
               mul_valid_out,
               fma_valid_out,
               fix_valid_out
               ));
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    rst_n        = 1'b0;
    add_valid_in = 1'b0;
    mul_valid_in = 1'b0;
    fma_valid_in = 1'b0;
    fix_valid_in = 1'b0;
    add_in       = '0;
    mul_in       = '0;
    fma_in       = '0;
    fix_in       = '0;
    lt_in        = '0;
    void'($urandom(SEED_TB));
    load_vectors();
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    while (add_seen < add_vec.size() || mul_seen < mul_vec.size() || fma_seen < fma_vec.size()
           || fix_seen < fix_vec.size() || lt_done < lt_vec.size()) begin
      @(posedge clk);
      if (cycle > CYCLE_LIMIT) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
    repeat (4) @(posedge clk);

    if (add_pending.size() != 0 || mul_pending.size() != 0 || fma_pending.size() != 0
        || fix_pending.size() != 0 || add_valid_out || mul_valid_out || fma_valid_out
        || fix_valid_out) begin
      $fatal(1, "outputs left over after the last vector");
    end
    if (reset_checks == 0) begin
      $fatal(1, "valid outputs never sampled in reset");
    end
    $display("checked: add %0d, mul %0d, fma %0d, fix %0d, lt %0d", add_seen, mul_seen, fma_seen,
             fix_seen, lt_done);
    if (errors != 0) begin
      $fatal(1, "%0d mismatches", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
