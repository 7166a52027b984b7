// Reference model selection

class abx_tb_model_factory;
  static function abx_model_hook create(int unsigned build_id, abx_axi_mem_cfg mem_cfg);
`ifdef ABX_TB_MODEL
    abx_model_dpi_hook hook = new(build_id, mem_cfg);
    return hook;
`else
    abx_model_hook hook = new();
    return hook;
`endif
  endfunction
endclass
