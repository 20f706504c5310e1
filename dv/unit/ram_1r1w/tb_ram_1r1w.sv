// =============================================================================
// tb_ram_1r1w.sv : RAM wrapper as a delay line and under random access
// =============================================================================

module tb_ram_1r1w;

  localparam int CYCLES = 20_000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // One flop array and one macro tiling of three rows and two columns
  // ---------------------------------------------------------------------------
  localparam int SMALL_W = 40;
  localparam int SMALL_D = 48;
  localparam int LARGE_W = 100;
  localparam int LARGE_D = 130;
  localparam int SMALL_A = $clog2(SMALL_D);
  localparam int LARGE_A = $clog2(LARGE_D);

  // Delay line on the small RAM. Both lines read one address ahead of the
  // write, so a word leaves the read register DEPTH cycles after its write.
  logic [SMALL_A-1:0] line_wr_addr;
  logic [SMALL_A-1:0] line_rd_addr;
  logic [SMALL_W-1:0] line_in;
  logic [SMALL_W-1:0] line_out;

  dm_ram_1r1w #(
      .WIDTH(SMALL_W),
      .DEPTH(SMALL_D)
  ) u_line (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(line_wr_addr),
      .wr_data(line_in),
      .rd_en  (1'b1),
      .rd_addr(line_rd_addr),
      .rd_data(line_out)
  );

  // Delay line on the large RAM
  logic [LARGE_A-1:0] wide_wr_addr;
  logic [LARGE_A-1:0] wide_rd_addr;
  logic [LARGE_W-1:0] wide_in;
  logic [LARGE_W-1:0] wide_out;

  dm_ram_1r1w #(
      .WIDTH(LARGE_W),
      .DEPTH(LARGE_D)
  ) u_wide_line (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(wide_wr_addr),
      .wr_data(wide_in),
      .rd_en  (1'b1),
      .rd_addr(wide_rd_addr),
      .rd_data(wide_out)
  );

  // Random access on a second large RAM
  logic               random_wr_en;
  logic [LARGE_A-1:0] random_wr_addr;
  logic [LARGE_W-1:0] random_wr_data;
  logic               random_rd_en;
  logic [LARGE_A-1:0] random_rd_addr;
  logic [LARGE_W-1:0] random_rd_data;

  dm_ram_1r1w #(
      .WIDTH(LARGE_W),
      .DEPTH(LARGE_D)
  ) u_random (
      .clk    (clk),
      .wr_en  (random_wr_en),
      .wr_addr(random_wr_addr),
      .wr_data(random_wr_data),
      .rd_en  (random_rd_en),
      .rd_addr(random_rd_addr),
      .rd_data(random_rd_data)
  );

  // Branches taken
  initial begin
    if (u_line.USE_MACRO) $fatal(1, "small RAM is not in flops");
    if (!u_wide_line.USE_MACRO || !u_random.USE_MACRO) $fatal(1, "large RAM is not tiled");
  end

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------
  logic [SMALL_W-1:0] line_history  [ CYCLES];
  logic [LARGE_W-1:0] wide_history  [ CYCLES];
  logic [LARGE_W-1:0] model         [LARGE_D];
  bit                 written       [LARGE_D];
  logic [LARGE_W-1:0] expected_read;
  bit                 read_known;
  bit                 read_collided;
  bit                 old_known;
  logic [LARGE_W-1:0] collided_word;

  function automatic logic [LARGE_W-1:0] random_word();
    return LARGE_W'({$urandom, $urandom, $urandom, $urandom});
  endfunction

  initial begin
    int seed;
    int line_checked;
    int wide_checked;
    int random_checked;
    int collisions;
    int undefined_checked;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    line_wr_addr      = '0;
    line_rd_addr      = SMALL_A'(1);
    wide_wr_addr      = '0;
    wide_rd_addr      = LARGE_A'(1);
    random_wr_en      = 1'b0;
    random_rd_en      = 1'b0;
    random_wr_addr    = '0;
    random_rd_addr    = '0;
    read_known        = 1'b0;
    read_collided     = 1'b0;
    old_known         = 1'b0;
    line_checked      = 0;
    wide_checked      = 0;
    random_checked    = 0;
    collisions        = 0;
    undefined_checked = 0;
    for (int i = 0; i < LARGE_D; i++) written[i] = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Outputs of the previous access
      if (cycle >= SMALL_D) begin
        if (line_out !== line_history[cycle-SMALL_D]) begin
          $display("cycle %0d: delay line %h, expected %h", cycle, line_out,
                   line_history[cycle-SMALL_D]);
          $fatal(1, "small delay line mismatch");
        end
        line_checked++;
      end
      if (cycle >= LARGE_D) begin
        if (wide_out !== wide_history[cycle-LARGE_D]) begin
          $display("cycle %0d: delay line %h, expected %h", cycle, wide_out,
                   wide_history[cycle-LARGE_D]);
          $fatal(1, "large delay line mismatch");
        end
        wide_checked++;
      end
      if (read_known) begin
        if (random_rd_data !== expected_read) begin
          $display("cycle %0d: read %h, expected %h", cycle, random_rd_data, expected_read);
          $fatal(1, "random access mismatch");
        end
        random_checked++;
      end

      // A same-cycle read on the macros must match neither word, so a user
      // that relies on the old word fails in simulation.
      if (read_collided) begin
        if (random_rd_data === collided_word ||
            (old_known && random_rd_data === expected_read)) begin
          $display("cycle %0d: same-cycle read %h, old %h, new %h", cycle, random_rd_data,
                   expected_read, collided_word);
          $fatal(1, "same-cycle read returned a defined word");
        end
        undefined_checked++;
        read_collided = 1'b0;
      end

      // Inputs of this cycle
      line_in             = SMALL_W'(random_word());
      wide_in             = random_word();
      line_history[cycle] = line_in;
      wide_history[cycle] = wide_in;
      if (cycle > 0) begin
        line_wr_addr = line_rd_addr;
        line_rd_addr = line_rd_addr == SMALL_A'(SMALL_D - 1) ? '0 : line_rd_addr + 1'b1;
        wide_wr_addr = wide_rd_addr;
        wide_rd_addr = wide_rd_addr == LARGE_A'(LARGE_D - 1) ? '0 : wide_rd_addr + 1'b1;
      end

      random_wr_en = $urandom_range(1) == 1;
      random_wr_addr = LARGE_A'($urandom_range(LARGE_D - 1));
      random_wr_data = random_word();
      random_rd_en = $urandom_range(3) != 0;
      random_rd_addr = $urandom_range(3) == 0 ? random_wr_addr :
          LARGE_A'($urandom_range(LARGE_D - 1));

      // Read data holds while rd_en is low. A read of the address being
      // written is undefined and only checked against both words.
      if (random_rd_en) begin
        read_collided = random_wr_en && random_wr_addr == random_rd_addr;
        old_known     = written[random_rd_addr];
        read_known    = old_known && !read_collided;
        expected_read = model[random_rd_addr];
        collided_word = random_wr_data;
        if (read_collided) collisions++;
      end
      if (random_wr_en) begin
        model[random_wr_addr]   = random_wr_data;
        written[random_wr_addr] = 1'b1;
      end
    end

    $display("checked %0d small and %0d large delay-line words, %0d random reads", line_checked,
             wide_checked, random_checked);
    $display("checked %0d of %0d same-cycle reads as undefined", undefined_checked, collisions);
    if (random_checked == 0 || collisions == 0 || undefined_checked == 0) begin
      $fatal(1, "stimulus missed a case");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
