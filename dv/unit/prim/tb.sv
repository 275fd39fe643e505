module tb;
  import pnj_unit_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = 2 * Cycles;

  logic        clk;
  logic        rst_n;
  int unsigned seed;
  int unsigned errors       [15];
  int unsigned activity     [15];
  int unsigned flips        [ 5];
  int unsigned sweeps       [ 2];
  int unsigned between      [ 2];
  int unsigned total_errors;

  tb_fifo #(
      .Depth(4)
  ) u_fifo4 (
      .clk_i      (clk),
      .errors_o   (errors[0]),
      .transfers_o(activity[0])
  );

  tb_fifo #(
      .Depth(3)
  ) u_fifo3 (
      .clk_i      (clk),
      .errors_o   (errors[1]),
      .transfers_o(activity[1])
  );

  tb_fifo #(
      .Depth(1)
  ) u_fifo1 (
      .clk_i      (clk),
      .errors_o   (errors[2]),
      .transfers_o(activity[2])
  );

  // flops, then macro tilings: narrow 2x2, wide 2x1, narrow 3x1 with an empty mux row, and
  // register files 1x2
  tb_ram #(
      .Depth(16),
      .Width(8),
      .Kind (0)
  ) u_ram_flops (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[3]),
      .reads_o (activity[3]),
      .flips_o (flips[0])
  );

  tb_ram #(
      .Depth(4096),
      .Width(60),
      .Kind (1)
  ) u_ram_narrow (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[4]),
      .reads_o (activity[4]),
      .flips_o (flips[1])
  );

  tb_ram #(
      .Depth(512),
      .Width(130),
      .Kind (2)
  ) u_ram_wide (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[5]),
      .reads_o (activity[5]),
      .flips_o (flips[2])
  );

  tb_ram #(
      .Depth(5000),
      .Width(20),
      .Kind (1)
  ) u_ram_odd_rows (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[11]),
      .reads_o (activity[11]),
      .flips_o (flips[3])
  );

  tb_ram #(
      .Depth(256),
      .Width(38),
      .Kind (3)
  ) u_ram_regfile (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[12]),
      .reads_o (activity[12]),
      .flips_o (flips[4])
  );

  // several tiles: wide 10 rows (tiles of 4, 4 and 2), narrow 9 rows of two columns (4, 4 and 1)
  tb_tiles #(
      .Depth(2560),
      .Width(250),
      .Kind (2)
  ) u_tiles_wide (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .errors_o (errors[13]),
      .reads_o  (activity[13]),
      .sweeps_o (sweeps[0]),
      .between_o(between[0])
  );

  tb_tiles #(
      .Depth(18000),
      .Width(60),
      .Kind (1)
  ) u_tiles_narrow (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .errors_o (errors[14]),
      .reads_o  (activity[14]),
      .sweeps_o (sweeps[1]),
      .between_o(between[1])
  );

  tb_rf #(
      .Depth(16),
      .Width(8)
  ) u_rf_flops (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[6]),
      .reads_o (activity[6])
  );

  tb_rf #(
      .Depth(256),
      .Width(70)
  ) u_rf_macros (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[7]),
      .reads_o (activity[7])
  );

  tb_rf #(
      .Depth(384),
      .Width(20)
  ) u_rf_odd_rows (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .errors_o(errors[8]),
      .reads_o (activity[8])
  );

  tb_rst_sync #(
      .Stages(2)
  ) u_rst_sync2 (
      .clk_i   (clk),
      .errors_o(errors[9]),
      .resets_o(activity[9])
  );

  tb_rst_sync #(
      .Stages(3)
  ) u_rst_sync3 (
      .clk_i   (clk),
      .errors_o(errors[10]),
      .resets_o(activity[10])
  );

  `include "pnj_unit_clock.svh"

  pnj_unit_watchdog #(.Cycles(WatchdogCycles)) u_watchdog ();

  initial begin
    seed = run_seed();
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    repeat (Cycles) @(posedge clk);
    #1;

    total_errors = 0;
    foreach (errors[i]) total_errors += errors[i];
    foreach (activity[i]) begin
      if (activity[i] == 0) begin
        $display("checker %0d saw no traffic", i);
        total_errors++;
      end
    end
    foreach (sweeps[i]) begin
      if (sweeps[i] == 0 || between[i] == 0) begin
        $display("tiles %0d: %0d back-to-back reads of two tiles, %0d writes between reads", i,
                 sweeps[i], between[i]);
        total_errors++;
      end
    end
    foreach (flips[i]) begin
      if (flips[i] == 0) begin
        $display("ram %0d saw no flipped bit", i);
        total_errors++;
      end
    end
    $display(
        "seed %0d: fifo transfers %0d %0d %0d, ram reads %0d %0d %0d %0d %0d, rf reads %0d %0d %0d",
        seed, activity[0], activity[1], activity[2], activity[3], activity[4], activity[5],
        activity[11], activity[12], activity[6], activity[7], activity[8]);
    $display("tile reads %0d %0d, across tiles %0d %0d, write between %0d %0d", activity[13],
             activity[14], sweeps[0], sweeps[1], between[0], between[1]);
    finish_test((total_errors == 0) ? "" : $sformatf("%0d errors", total_errors));
  end

endmodule
