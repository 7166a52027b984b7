// Queue ring placement

class abx_queue_geom;
  int unsigned queue;
  int unsigned size;
  longint unsigned desc_base;
  longint unsigned avail_base;
  longint unsigned used_base;

  function longint unsigned avail_idx_addr();
    return avail_base + 2;
  endfunction

  function longint unsigned avail_slot_addr(int unsigned index);
    return avail_base + 4 + 2 * longint'(index % size);
  endfunction

  function longint unsigned used_flags_addr();
    return used_base;
  endfunction

  function longint unsigned used_idx_addr();
    return used_base + 2;
  endfunction

  function longint unsigned used_elem_addr(int unsigned index);
    return used_base + 4 + 8 * longint'(index % size);
  endfunction

  function longint unsigned avail_bytes();
    return 6 + 2 * longint'(size);
  endfunction

  function longint unsigned used_bytes();
    return 6 + 8 * longint'(size);
  endfunction
endclass
