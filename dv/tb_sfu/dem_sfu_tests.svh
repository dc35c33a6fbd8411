// Each op kind once with a few packets around it
class dem_sfu_test_smoke extends dem_sfu_test;
  function new();
    super.new("smoke");
    max_cycles = 200_000;
  endfunction

  task run();
    sfu_desc_t d;
    sfu_cpl_t  cpl;
    sfu_pkt_t  p;

    // Meter 1 color-blind and full, meter 2 color-aware, meter 3 disabled
    d = sfu_make_mtr_set(1, SFU_RATE_1G, 2 * SFU_RATE_1G, 3000, 6000, 1'b1, 1'b0, 1'b1);
    expect_status(d, SFU_STATUS_OK, cpl);
    d = sfu_make_mtr_set(2, SFU_RATE_10M, SFU_RATE_1G, 1500, 1500, 1'b1, 1'b1, 1'b0);
    expect_status(d, SFU_STATUS_OK, cpl);

    // Packets on counters 3 and 4 over every meter mode and pre-color
    for (int i = 0; i < 24; i++) begin
      p = '{default: '0};
      p.ctr_en = i % 5 != 4;
      p.ctr_index = sfu_ctr_index_t'(3 + i % 2);
      p.mtr_en = i % 4 != 0;
      p.mtr_index = sfu_mtr_index_t'(i % 4);
      p.length = sfu_length_t'(64 + 100 * i);
      p.color = 2'(i % 4);
      p.tag = 16'(16'hA000 + i);
      env.send(p);
      if (i % 6 == 5) env.idle(1);
    end
    env.wait_sent();
    env.wait_cycles(SFU_RESULT_EDGES);

    d = sfu_make_desc(SFU_OP_CTR_READ, 3);
    expect_status(d, SFU_STATUS_OK, cpl);
    sfu_log::check(cpl.packets != 0, "smoke: counter 3 reads no packets");
    d = sfu_make_desc(SFU_OP_CTR_READ, 4);
    d.clear = 1'b1;
    expect_status(d, SFU_STATUS_OK, cpl);
    d = sfu_make_desc(SFU_OP_CTR_READ, 4);
    expect_status(d, SFU_STATUS_OK, cpl);
    sfu_log::check(cpl.packets == 0 && cpl.bytes == 0, "smoke: counter 4 not cleared");
    d = sfu_make_desc(SFU_OP_CTR_WRITE, 5);
    d.packets = 64'h0123_4567_89AB_CDEF;
    d.bytes = 64'hFEDC_BA98_7654_3210;
    expect_status(d, SFU_STATUS_OK, cpl);
    d = sfu_make_desc(SFU_OP_CTR_READ, 5);
    expect_status(d, SFU_STATUS_OK, cpl);
    d = sfu_make_desc(SFU_OP_MTR_READ, 1);
    expect_status(d, SFU_STATUS_OK, cpl);
    d = sfu_make_desc(SFU_OP_MTR_READ, 2);
    expect_status(d, SFU_STATUS_OK, cpl);
    d = sfu_make_desc(4'd7, 0);
    expect_status(d, SFU_STATUS_BADCMD, cpl);
    d = sfu_make_desc(SFU_OP_CTR_READ, SFU_COUNTERS);
    expect_status(d, SFU_STATUS_BADARG, cpl);
    $display("smoke: %0d packets, %0d results, colors %0d %0d %0d %0d", env.mon.accepted,
             env.mon.results, env.mon.colors[0], env.mon.colors[1], env.mon.colors[2],
             env.mon.colors[3]);
  endtask
endclass

function automatic dem_sfu_test make_main_test(string name);
  dem_sfu_test_smoke smoke;
  case (name)
    "smoke": begin
      smoke = new();
      return smoke;
    end
    default: return null;
  endcase
endfunction
