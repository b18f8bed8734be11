// Bench clocks, resets and cycle counts
interface sx_tb_ctl_if;
  logic    clk;
  logic    fe_clk;
  logic    rst_n;
  logic    fe_rst_n;
  logic    core_run;
  logic    hold_intake;
  longint  core_cycles;
  int      fe_period_ps;
  logic [1:0] irq;
  // Correlation shapes whose closed-loop channel passed its tracking checks
  logic [3:0] shape_tracked = '0;
endinterface
