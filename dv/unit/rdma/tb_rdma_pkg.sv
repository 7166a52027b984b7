// Read engine testbench helpers

package tb_rdma_pkg;

  // Host memory contents, a fixed function of the byte address
  function automatic logic [7:0] mem_byte(longint unsigned addr);
    longint unsigned mixed;
    mixed = (addr + 64'd17) * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63:56] ^ addr[7:0];
  endfunction

  // Pages that answer with an error while error injection is on
  function automatic logic [1:0] page_resp(longint unsigned addr, bit enable);
    longint unsigned page;
    page = addr >> 12;
    if (!enable || (page * 64'd2654435761) % 64'd11 != 64'd3) begin
      return 2'b00;
    end
    return page[0] ? 2'b11 : 2'b10;
  endfunction

endpackage
