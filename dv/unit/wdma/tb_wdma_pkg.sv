// Write engine testbench helpers

package tb_wdma_pkg;

  // One strobed byte as the subordinate writes it
  typedef struct {
    longint unsigned addr;
    logic [7:0]      data;
    int              id;
  } wbyte_t;

  // Bytes of host memory nobody has written, a fixed function of the address
  function automatic logic [7:0] background(longint unsigned addr);
    longint unsigned mixed;
    mixed = (addr + 64'd5) * 64'hD6E8_FEB8_6659_FD93;
    return mixed[63:56];
  endfunction

  // Pages that answer writes with an error while injection is on
  function automatic logic [1:0] page_resp(longint unsigned addr, bit enable);
    longint unsigned page;
    page = addr >> 12;
    if (!enable || (page * 64'd2654435761) % 64'd7 != 64'd2) begin
      return 2'b00;
    end
    return page[0] ? 2'b11 : 2'b10;
  endfunction

endpackage
