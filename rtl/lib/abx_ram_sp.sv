// Single-port RAM

module abx_ram_sp #(
    parameter  int WIDTH  = 72,
    parameter  int DEPTH  = 1024,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem[DEPTH];

  if (DEPTH < 2) begin : g_check
    $error("abx_ram_sp needs DEPTH >= 2");
  end

  // Write, or read into the output register
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem[i_addr];
      end
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Corrupt or inspect a stored word from a testbench. Call the functions
  // by hierarchical name, for example u_dut.u_ram.flip_bit(3, 5) or
  // u_dut.g_bank[2].u_ram.poke(7, word). Such calls work in Verilator, also
  // through generate scopes, with no DPI export or public signal. A flipped
  // bit shows up on the next read of that address.
  function automatic void flip_bit(input int addr, input int bit_index);
    if (addr < 0 || addr >= DEPTH || bit_index < 0 || bit_index >= WIDTH) begin
      $error("abx_ram_sp: flip_bit(%0d, %0d) out of range", addr, bit_index);
    end else begin
      mem[addr][bit_index] = ~mem[addr][bit_index];
    end
  endfunction

  function automatic void poke(input int addr, input logic [WIDTH-1:0] value);
    if (addr < 0 || addr >= DEPTH) begin
      $error("abx_ram_sp: poke(%0d) out of range", addr);
    end else begin
      mem[addr] = value;
    end
  endfunction

  function automatic logic [WIDTH-1:0] peek(input int addr);
    if (addr < 0 || addr >= DEPTH) begin
      $error("abx_ram_sp: peek(%0d) out of range", addr);
      return 'x;
    end
    return mem[addr];
  endfunction

  assert property (i_en |-> int'(i_addr) < DEPTH);
`endif

endmodule : abx_ram_sp
