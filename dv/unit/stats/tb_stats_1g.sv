// The bat_stats testbench with the 1G path built in and its lane driven.
module tb_stats_1g;

  tb_stats #(
      .US1G_EN(1'b1)
  ) u_bench ();

endmodule
