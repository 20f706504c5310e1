// =============================================================================
// tb_octal.sv : eight receive lanes on one clock
// =============================================================================

`timescale 1ns / 10ps

module tb_octal;

  import dm_pkg::*;
  import tb_octal_pkg::*;

  // The lanes run at LANE_WIDTH 32. Eight lanes at the full width of 224 do
  // not fit this machine's memory and build time.
  localparam int LANE_WIDTH = tb_octal_pkg::WIDTH;

`include "tb_octal_lane.svh"

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;

  always #1 clk = ~clk;

  longint cycles;
  int     finished;

  always @(posedge clk) cycles <= cycles + 1;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < LANE_COUNT; lane++) begin : g_lane
    tb_octal_if #(.LANES(LANE_WIDTH)) bus (.clk(clk));

    dm_lane #(
        .LANE_WIDTH(LANE_WIDTH)
    ) dut (
        .clk          (clk),
        .rst_n        (bus.rst_n),
        .presetn      (bus.presetn),
        .adc_sample   (bus.adc_sample),
        .pi_code      (bus.pi_code),
        .skew_trim    (bus.skew_trim),
        .psel         (bus.psel),
        .penable      (bus.penable),
        .pwrite       (bus.pwrite),
        .paddr        (bus.paddr),
        .pwdata       (bus.pwdata),
        .pstrb        (bus.pstrb),
        .pprot        (bus.pprot),
        .prdata       (bus.prdata),
        .pready       (bus.pready),
        .pslverr      (bus.pslverr),
        .m_axis_tvalid(bus.tvalid),
        .m_axis_tready(bus.tready),
        .m_axis_tdata (bus.tdata),
        .m_axis_tuser (bus.tuser),
        .irq          (bus.irq)
    );

    // Ports are driven from time 0, so the first edge sees both resets
    initial begin
      octal_lane script;
      octal_plan::load();
      if (!octal_plan::compare_only) begin
        script = new(bus, lane);
        script.run_script();
      end
      finished++;
    end
  end

  // ---------------------------------------------------------------------------
  // Run and comparison
  // ---------------------------------------------------------------------------
  // The undisturbed and the disturbed run are independent and may run side
  // by side. A third call with +COMPARE=1 compares their digests: every lane
  // up to its own first disturbance, and the lanes left alone to the end.
  initial begin
    string  digest_path;
    string  reference_path;
    longint touched;
    longint lines;

    octal_plan::load();
    if (!$value$plusargs("DIGEST=%s", digest_path)) digest_path = "octal.digest";
    if (octal_plan::compare_only) begin
      if (!$value$plusargs("REFERENCE=%s", reference_path))
        octal_log::error(-1, 0, "no +REFERENCE digest of an undisturbed run to compare with");
      else if (!octal_plan::disturb)
        octal_log::error(-1, 0, "+COMPARE=1 needs the plan of the disturbed run, +DISTURB=1");
      else
        for (int lane = 0; lane < LANE_COUNT; lane++) begin
          touched = octal_plan::first_touch(lane);
          lines   = tb_octal_compare(reference_path, digest_path, lane, touched);
          $display("SUMMARY lane %0d: %0d digest lines equal to the undisturbed run before cycle %0d",
                   lane, lines, touched);
          if (lines < 0) octal_log::error(lane, 0, "outputs differ from the undisturbed run");
          else if (lines < touched / octal_plan::window)
            octal_log::error(lane, 0, "too few digest lines to compare");
        end
    end else begin
      if (tb_octal_digest_open(digest_path, octal_plan::window) != 0)
        octal_log::error(-1, 0, $sformatf("digest file %s cannot be written", digest_path));
      $display("INFO    %0d lanes at width %0d, seed %0d, %0d disturbances %s, calibration %s",
               LANE_COUNT, LANE_WIDTH, octal_plan::seed, octal_plan::hits,
               octal_plan::disturb ? "applied" : "planned only",
               octal_plan::calibrate ? "on" : "off");
      fork
        wait (finished == LANE_COUNT);
        begin
          wait (cycles > octal_plan::end_cycle() + 20000);
          octal_log::error(-1, cycles, "watchdog: the lane scripts did not end");
        end
      join_any
      tb_octal_digest_close();
    end

    $display("SUMMARY %0d cycles, %0d errors", cycles, octal_log::errors);
    if (octal_log::errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", octal_log::errors);
    end
    $finish;
  end

endmodule
