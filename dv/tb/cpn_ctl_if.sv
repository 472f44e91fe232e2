interface cpn_ctl_if (
    input logic clk
);

  logic rst_n;
  logic irq_done;
  logic irq_error;

endinterface
