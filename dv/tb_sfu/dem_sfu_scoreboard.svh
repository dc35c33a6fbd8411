// Scoreboard of the stateful stage: slots in stamp order through the model

class dem_sfu_scoreboard;

  dem_sfu_model model;

  int errors;
  longint unsigned packets_checked;
  longint unsigned operations_checked;
  longint unsigned refreshes_checked;

  function new();
    model = new();
  endfunction

  // Internal reset released, before the edge with stamp 0
  function void reset_released();
  endfunction

  // Every accept edge in order, valid low for an idle input cycle
  function void input_cycle(bit [31:0] stamp, bit valid, sfu_pkt_t p);
  endfunction

  // Every cycle with sfu_out_valid high, in order
  function void output_seen(sfu_result_t r);
  endfunction

  // Doorbell answered OKAY, with the stamp of the edge ending its perform cycle
  function void doorbell(sfu_desc_t d, bit [31:0] stamp);
  endfunction

  // Completion as software read it
  function void completion(sfu_cpl_t c);
  endfunction

  function void check_final();
  endfunction

  function sfu_counts_t predicted_counts();
    return model.global_counts();
  endfunction

  function longint unsigned predicted_refresh_drops();
    return 0;
  endfunction

endclass
