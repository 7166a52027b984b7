// Register port tests

localparam bit [31:0] SPEC_VERSION = 32'h0001_0000;

// BUILD0 and BUILD1 as the field tables give them for this build's sizes
function automatic bit [31:0] build0_from_fields();
  bit [31:0] value = '0;
  value |= 32'(abx_cfg_pkg::ARRAY_ROWS) << ABX_BUILD0_ROWS_SHIFT;
  value |= 32'(abx_cfg_pkg::ARRAY_COLS) << ABX_BUILD0_COLS_SHIFT;
  value |= 32'(abx_cfg_pkg::NUM_QUEUES) << ABX_BUILD0_QUEUES_SHIFT;
  value |= 32'(ABX_BUILD0_FORMAT_INT8 | ABX_BUILD0_FORMAT_INT4);
  if (abx_cfg_pkg::FP_ENABLE) value |= 32'(ABX_BUILD0_FORMAT_E4M3 | ABX_BUILD0_FORMAT_MXFP4);
  return value;
endfunction

function automatic bit [31:0] build1_from_fields();
  return (32'(abx_cfg_pkg::SPAD_BYTES / 1024) << ABX_BUILD1_SPAD_KIB_SHIFT) |
         (32'(abx_cfg_pkg::AXI_DATA_W) << ABX_BUILD1_DATA_BITS_SHIFT);
endfunction

// Expected BUILD registers, from the specification's table where it has one
task automatic expected_build(output bit [31:0] build0, output bit [31:0] build1);
  build0 = build0_from_fields();
  build1 = build1_from_fields();
  if (BUILD_NAME == "server" || BUILD_NAME == "edge") begin
    bit [31:0] table0 = (BUILD_NAME == "server") ? 32'(ABX_BUILD0_SERVER) : 32'(ABX_BUILD0_EDGE);
    bit [31:0] table1 = (BUILD_NAME == "server") ? 32'(ABX_BUILD1_SERVER) : 32'(ABX_BUILD1_EDGE);
    abx_tb_report::check(table0 == build0 && table1 == build1, $sformatf(
                         "header BUILD values %h %h disagree with the %s sizes (%h %h)",
                         table0,
                         table1,
                         BUILD_NAME,
                         build0,
                         build1
                         ));
    build0 = table0;
    build1 = table1;
  end
endtask

task automatic expect_reg(bit [15:0] addr, bit [31:0] want, string name, bit [31:0] mask = '1);
  bit [31:0] value;
  bit [ 1:0] resp;
  axil.read(addr, value, resp);
  if (resp != ABX_AXI_OKAY)
    abx_tb_report::error($sformatf("%s (%h) read answered %0d", name, addr, resp));
  else if ((value & mask) != (want & mask))
    abx_tb_report::error(
        $sformatf("%s (%h) reads %h, expected %h under mask %h", name, addr, value, want, mask));
endtask

task automatic test_csr_id_read();
  bit [31:0] build0;
  bit [31:0] build1;
  expected_build(build0, build1);
  expect_reg(16'(ABX_ID), 32'(ABX_ID_MAGIC), "ID");
  expect_reg(16'(ABX_VERSION), SPEC_VERSION, "VERSION");
  expect_reg(16'(ABX_BUILD0), build0, "BUILD0");
  expect_reg(16'(ABX_BUILD1), build1, "BUILD1");

  // Identification ignores writes
  axil.write32(16'(ABX_ID), 32'h0);
  axil.write32(16'(ABX_BUILD0), 32'h0);
  expect_reg(16'(ABX_ID), 32'(ABX_ID_MAGIC), "ID after a write");
  expect_reg(16'(ABX_BUILD0), build0, "BUILD0 after a write");
  $display("[%0t] %s build: BUILD0 %h BUILD1 %h", $time, BUILD_NAME, build0, build1);
endtask

// Reset value of one register offset, 0 where the map names no register
function automatic bit [31:0] global_reset_value(bit [11:0] offset, bit [31:0] build0,
                                                 bit [31:0] build1);
  case (offset)
    12'(ABX_ID): return 32'(ABX_ID_MAGIC);
    12'(ABX_VERSION): return SPEC_VERSION;
    12'(ABX_BUILD0): return build0;
    12'(ABX_BUILD1): return build1;
    12'(ABX_STATUS): return 32'(ABX_STATUS_IDLE);
    12'(ABX_SCRUB_CTRL): return 32'(ABX_SCRUB_CTRL_RESET);
    default: return 32'h0;
  endcase
endfunction

task automatic test_csr_reset_values();
  bit [31:0] build0;
  bit [31:0] build1;
  bit [31:0] value;
  bit [1:0] resp;
  longint unsigned start;
  int unsigned reads = 0;
  expected_build(build0, build1);

  // Read STATUS in the first cycle after reset
  rst_n <= 1'b0;
  mem_rst_n <= 1'b0;
  wait_cycles(8);
  axil.max_valid_delay = 0;
  fork
    begin
      rst_n <= 1'b1;
      mem_rst_n <= 1'b1;
    end
    axil.read(16'(ABX_STATUS), value, resp);
  join
  abx_tb_report::check(resp == ABX_AXI_OKAY && value == 32'(ABX_STATUS_IDLE), $sformatf(
                       "STATUS in the first cycle after reset reads %h resp %0d", value, resp));
  axil.max_valid_delay = 3;

  // Every offset of page 0, with SPAD_READY free to rise meanwhile
  for (int offset = 0; offset < 'h100; offset += 4) begin
    bit [31:0] mask = (offset == ABX_STATUS) ? ~32'(ABX_STATUS_SPAD_READY) : '1;
    expect_reg(16'(offset), global_reset_value(12'(offset), build0, build1), $sformatf(
               "page 0 offset %h", offset), mask);
    reads++;
  end
  for (int i = 0; i < 16; i++) begin
    int offset = 'h100 + ($urandom % 'hF00) & ~3;
    expect_reg(16'(offset), 0, $sformatf("page 0 offset %h", offset));
  end

  // Queue pages read zero, and so do pages past the last queue
  for (int page = 1; page < 16; page++) begin
    for (int offset = 0; offset < 'h80; offset += 4) begin
      expect_reg(16'(page * 'h1000 + offset), 0, $sformatf("page %0d offset %h", page, offset));
      reads++;
    end
  end
  $display("[%0t] %0d register offsets read", $time, reads);

  // The scratchpad initialization finishes on its own
  start = cycle;
  do begin
    axil.read32(16'(ABX_STATUS), value);
  end while (!value[1] && cycle - start < 50_000);
  abx_tb_report::check((value & 32'(ABX_STATUS_SPAD_READY)) != 0, $sformatf(
                       "SPAD_READY not set %0d cycles after reset", cycle - start));
  $display("[%0t] SPAD_READY after about %0d cycles of polling", $time, cycle - start);

  // Nothing touches host memory while every queue is disabled
  abx_tb_report::check(u_mem.log.writes.size() == 0 && u_mem.log.reads.size() == 0, $sformatf(
                       "%0d writes and %0d reads with every queue disabled",
                       u_mem.log.writes.size(),
                       u_mem.log.reads.size()
                       ));
endtask
