// Interrupt and reset view for testbench classes

interface abx_tb_irq_if (
    input logic clk
);
  // Sized for the most queues of any build
  logic [15:0] irq;
  logic rst_n;
endinterface
