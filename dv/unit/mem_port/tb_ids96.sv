module tb_ids96;

  import imc_pkg::*;

  // fewer outstanding IDs than the 8-bit ID allows, and not a power of two,
  // with the host read queue of the small configuration
  function automatic imc_cfg_t config_ids96();
    imc_cfg_t cfg;
    cfg = IMC_CFG;
    cfg.mem_outstanding = 96;
    cfg.mem_read_queue  = 8;
    return cfg;
  endfunction

  tb #(
    .CFG(config_ids96())
  ) u_tb ();

endmodule
