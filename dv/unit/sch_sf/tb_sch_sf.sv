// Snoop filter unit testbench: one bench per set count, +sets selects the one that runs

module tb_sch_sf;

  int sets;

  initial begin
    if (!$value$plusargs("sets=%d", sets)) sets = 16;
    if (sets != 8 && sets != 16 && sets != 64) begin
      $display("TEST FAILED sch_sf: no bench for +sets=%0d", sets);
      $fatal(1, "unsupported set count");
    end
  end

  sch_sf_bench #(.SF_SETS(8)) u_bench_8 ();
  sch_sf_bench #(.SF_SETS(16)) u_bench_16 ();
  sch_sf_bench #(.SF_SETS(64)) u_bench_64 ();

endmodule
