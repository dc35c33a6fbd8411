// Stateful stage model and scoreboard against cases worked by hand
module dem_sfu_model_selftest;
  import dem_sfu_tb_pkg::*;

  // Fields of every width are compared through one 64-bit check
  // verilator lint_off WIDTHEXPAND

  localparam longint unsigned UNIT = 64'd1 << SFU_FRAC_BITS;
  localparam int I = SFU_INIT_LENGTH;
  localparam int P = SFU_REFRESH_PERIOD;
  localparam bit NARROW = SFU_TS_BITS == 16;

  dem_sfu_model model;
  int faults;
  int checks;
  bit [15:0] next_tag;

  function automatic void fail(string message);
    faults++;
    $error("dem_sfu_model_selftest: %s", message);
  endfunction

  function automatic void expect_value(string what, longint unsigned got, longint unsigned want);
    checks++;
    if (got != want) fail($sformatf("%s: got %0d, expected %0d", what, got, want));
  endfunction

  // Descriptors and packets

  function automatic sfu_desc_t desc(bit [3:0] opcode, int index);
    sfu_desc_t d;
    d = '{default: '0};
    d.opcode = opcode;
    d.tag = next_tag++;
    d.index = 16'(index);
    return d;
  endfunction

  function automatic sfu_desc_t ctr_read(int index, bit clear);
    sfu_desc_t d;
    d = desc(SFU_OP_CTR_READ, index);
    d.clear = clear;
    return d;
  endfunction

  function automatic sfu_desc_t ctr_write(int index, bit [63:0] packets, bit [63:0] bytes);
    sfu_desc_t d;
    d = desc(SFU_OP_CTR_WRITE, index);
    d.packets = packets;
    d.bytes = bytes;
    return d;
  endfunction

  function automatic sfu_desc_t mtr_set(int index, bit [31:0] cir, bit [31:0] pir, bit [31:0] cbs,
                                        bit [31:0] pbs, bit enable, bit aware, bit fill);
    sfu_desc_t d;
    d = desc(SFU_OP_MTR_SET, index);
    d.cir = cir;
    d.pir = pir;
    d.cbs = cbs;
    d.pbs = pbs;
    d.enable = enable;
    d.aware = aware;
    d.fill = fill;
    return d;
  endfunction

  function automatic sfu_pkt_t packet(bit [31:0] stamp, bit ctr_en, int ctr, bit mtr_en, int mtr,
                                      int length, bit [1:0] color);
    sfu_pkt_t p;
    p.stamp = stamp;
    p.ctr_en = ctr_en;
    p.ctr_index = sfu_ctr_index_t'(ctr);
    p.mtr_en = mtr_en;
    p.mtr_index = sfu_mtr_index_t'(mtr);
    p.length = sfu_length_t'(length);
    p.color = color;
    p.tag = next_tag++;
    return p;
  endfunction

  function automatic sfu_result_t result(bit [1:0] color, bit [15:0] tag, bit counted, bit metered);
    sfu_result_t r;
    r.color = color;
    r.tag = tag;
    r.counted = counted;
    r.metered = metered;
    return r;
  endfunction

  // Run a packet through the model and compare its result
  function automatic void run_packet(string what, sfu_pkt_t p, bit [1:0] color, bit counted,
                                     bit metered);
    sfu_result_t got;
    got = model.packet(p, 0);
    checks++;
    if (got != result(color, p.tag, counted, metered))
      fail($sformatf(
           "%s: got color %0d tag %0d counted %0d metered %0d, %s",
           what,
           got.color,
           got.tag,
           got.counted,
           got.metered,
           $sformatf(
               "expected color %0d tag %0d counted %0d metered %0d", color, p.tag, counted, metered
           )
           ));
  endfunction

  // Run an operation and compare its status, stamp, tag and opcode
  function automatic sfu_cpl_t run_op(string what, sfu_desc_t d, bit [31:0] stamp,
                                      bit [3:0] status);
    sfu_cpl_t c;
    c = model.op(d, stamp);
    expect_value({what, " status"}, c.status, status);
    expect_value({what, " stamp"}, c.stamp, status == SFU_STATUS_OK ? stamp : 0);
    expect_value({what, " tag"}, c.tag, d.tag);
    expect_value({what, " opcode"}, c.opcode, d.opcode);
    return c;
  endfunction

  // An operation that returns no data
  function automatic void run_plain(string what, sfu_desc_t d, bit [31:0] stamp, bit [3:0] status);
    sfu_cpl_t c;
    sfu_cpl_t blank;
    c = run_op(what, d, stamp, status);
    blank = c;
    blank.packets = 0;
    blank.bytes = 0;
    blank.cir = 0;
    blank.pir = 0;
    blank.cbs = 0;
    blank.pbs = 0;
    blank.enable = 0;
    blank.aware = 0;
    blank.tc = 0;
    blank.tp = 0;
    checks++;
    if (c != blank) fail($sformatf("%s: data fields not 0", what));
  endfunction

  function automatic void expect_buckets(string what, int meter, longint unsigned tc,
                                         longint unsigned tp);
    sfu_meter_t m;
    m = model.meter_of(meter);
    expect_value({what, " Tc"}, m.tc, tc);
    expect_value({what, " Tp"}, m.tp, tp);
  endfunction

  // MTR_READ and its fields
  function automatic void expect_read(string what, int meter, bit [31:0] stamp, bit [31:0] cir,
                                      bit [31:0] pir, bit [31:0] cbs, bit [31:0] pbs, bit enable,
                                      bit aware, longint unsigned tc, longint unsigned tp);
    sfu_cpl_t c;
    c = run_op(what, desc(SFU_OP_MTR_READ, meter), stamp, SFU_STATUS_OK);
    expect_value({what, " CIR"}, c.cir, cir);
    expect_value({what, " PIR"}, c.pir, pir);
    expect_value({what, " CBS"}, c.cbs, cbs);
    expect_value({what, " PBS"}, c.pbs, pbs);
    expect_value({what, " enable"}, c.enable, enable);
    expect_value({what, " color-aware"}, c.aware, aware);
    expect_value({what, " Tc"}, c.tc, tc);
    expect_value({what, " Tp"}, c.tp, tp);
    expect_value({what, " packets"}, c.packets, 0);
    expect_value({what, " bytes"}, c.bytes, 0);
  endfunction

  function automatic void expect_counter(string what, int index, bit [31:0] stamp, bit clear,
                                         longint unsigned packets, longint unsigned bytes);
    sfu_cpl_t c;
    c = run_op(what, ctr_read(index, clear), stamp, SFU_STATUS_OK);
    expect_value({what, " packets"}, c.packets, packets);
    expect_value({what, " bytes"}, c.bytes, bytes);
    expect_value({what, " CIR"}, c.cir, 0);
    expect_value({what, " Tc"}, c.tc, 0);
  endfunction

  // Worked example of Decision and debit

  task automatic worked_example();
    model.reset();
    run_plain("example set", mtr_set(7, 1165, 2330, 2000, 6000, 1, 0, 1), 1000, SFU_STATUS_OK);
    // Same stamp, so elapsed is 0 and the buckets stay at 2,000 and 6,000 bytes
    run_plain("example retune", mtr_set(7, 1165, 2330, 3000, 6000, 1, 0, 0), 1000, SFU_STATUS_OK);
    expect_buckets("example before", 7, 2000 * UNIT, 6000 * UNIT);
    run_packet("example first", packet(1000, 0, 0, 1, 7, 1500, SFU_GREEN), SFU_GREEN, 0, 1);
    expect_buckets("example first", 7, 500 * UNIT, 4500 * UNIT);
    run_packet("example second", packet(1004, 0, 0, 1, 7, 1500, SFU_GREEN), SFU_YELLOW, 0, 1);
    expect_buckets("example second", 7, 500 * UNIT + 4660, 3000 * UNIT + 9320);
    expect_read("example read", 7, 1004, 1165, 2330, 3000, 6000, 1, 0, 500 * UNIT + 4660,
                3000 * UNIT + 9320);
    expect_value("example green count", model.global_counts().green, 1);
    expect_value("example yellow count", model.global_counts().yellow, 1);
    expect_value("example red count", model.global_counts().red, 0);
  endtask

  // Color modes against every pre-color

  task automatic color_modes();
    // Buckets of 100/200, 99/200 and 99/99 bytes against a 100-byte packet
    bit [31:0] cbs[3] = '{100, 99, 99};
    bit [31:0] pbs[3] = '{200, 200, 99};
    bit [1:0] blind[3] = '{SFU_GREEN, SFU_YELLOW, SFU_RED};
    bit [1:0] aware[4][3] = '{
        '{SFU_GREEN, SFU_YELLOW, SFU_RED},
        '{SFU_YELLOW, SFU_YELLOW, SFU_RED},
        '{SFU_RED, SFU_RED, SFU_RED},
        '{SFU_RED, SFU_RED, SFU_RED}
    };
    bit [1:0] want;
    longint unsigned tc;
    longint unsigned tp;
    int meter;
    int stamp;
    string what;

    model.reset();
    stamp = 2000;
    for (int mode_index = 0; mode_index < 2; mode_index++) begin
      bit mode;
      mode = mode_index[0];
      for (int color = 0; color < 4; color++) begin
        for (int level = 0; level < 3; level++) begin
          meter = 100 + mode_index * 12 + color * 3 + level;
          what = $sformatf(
              "%s pre-color %0d buckets %0d/%0d",
              mode ? "aware" : "blind",
              color,
              cbs[level],
              pbs[level]
          );
          run_plain(what, mtr_set(meter, 0, 0, cbs[level], pbs[level], 1, mode, 1), stamp,
                    SFU_STATUS_OK);
          stamp++;
          want = mode ? aware[color][level] : blind[level];
          run_packet(what, packet(stamp, 1, meter, 1, meter, 100, 2'(color)), want, 1, 1);
          stamp++;
          tc = cbs[level] * UNIT;
          tp = pbs[level] * UNIT;
          if (want == SFU_GREEN) tc -= 100 * UNIT;
          if (want != SFU_RED) tp -= 100 * UNIT;
          expect_buckets(what, meter, tc, tp);
        end
      end
    end
    // Blind gives 4 of each color, aware 1 green, 3 yellow and 8 red
    expect_value("mode green count", model.global_counts().green, 4 + 1);
    expect_value("mode yellow count", model.global_counts().yellow, 4 + 3);
    expect_value("mode red count", model.global_counts().red, 4 + 8);

    // Unmetered packets keep their pre-color, 3 included
    for (int color = 0; color < 4; color++) begin
      run_packet($sformatf("no meter pre-color %0d", color), packet(
                 stamp, 0, 0, 0, 100, 100, 2'(color)), 2'(color), 0, 0);
      stamp++;
      run_packet($sformatf("disabled meter pre-color %0d", color), packet(
                 stamp, 1, 9, 1, 99, 100, 2'(color)), 2'(color), 1, 0);
      stamp++;
    end
    expect_value("unmetered red count", model.global_counts().red, 12);
    expect_value("unmetered counter", model.packets_of(9), 4);
  endtask

  // MTR_SET with and without fill

  task automatic meter_set();
    model.reset();
    run_plain("set fill", mtr_set(20, 10, 20, 1000, 2000, 1, 0, 1), 5000, SFU_STATUS_OK);
    expect_buckets("set fill", 20, 1000 * UNIT, 2000 * UNIT);
    run_packet("drain green", packet(5001, 0, 0, 1, 20, 1000, SFU_GREEN), SFU_GREEN, 0, 1);
    expect_buckets("drain green", 20, 0, 1000 * UNIT);
    run_packet("drain yellow", packet(5002, 0, 0, 1, 20, 1000, SFU_GREEN), SFU_YELLOW, 0, 1);
    expect_buckets("drain yellow", 20, 10, 20);

    // Ten cycles at the new rates, no fill
    run_plain("retune", mtr_set(20, 100, 300, 1000, 2000, 1, 0, 0), 5012, SFU_STATUS_OK);
    expect_buckets("retune", 20, 1010, 3020);
    expect_read("retune read", 20, 5012, 100, 300, 1000, 2000, 1, 0, 1010, 3020);
    run_plain("refill by fill", mtr_set(20, 100, 300, 1000, 2000, 1, 0, 1), 5020, SFU_STATUS_OK);
    expect_buckets("refill by fill", 20, 1000 * UNIT, 2000 * UNIT);

    // Smaller bursts clamp without fill
    run_plain("shrink", mtr_set(20, 100, 300, 400, 500, 1, 0, 0), 5030, SFU_STATUS_OK);
    expect_read("shrink read", 20, 5030, 100, 300, 400, 500, 1, 0, 400 * UNIT, 500 * UNIT);
  endtask

  // Enabling a disabled meter

  task automatic meter_enable();
    model.reset();
    // Disabled and refilled from timestamp 0 for 6,000 cycles
    run_plain("disabled set", mtr_set(30, 5, 7, 50, 70, 0, 1, 0), 6000, SFU_STATUS_OK);
    expect_buckets("disabled set", 30, 30000, 42000);
    run_packet("disabled meter", packet(6010, 1, 30, 1, 30, 10, SFU_YELLOW), SFU_YELLOW, 1, 0);
    expect_buckets("disabled meter", 30, 30050, 42070);
    expect_read("disabled read", 30, 6010, 5, 7, 50, 70, 0, 1, 30050, 42070);

    run_plain("enable", mtr_set(30, 5, 7, 50, 70, 1, 1, 0), 6020, SFU_STATUS_OK);
    expect_buckets("enable", 30, 50 * UNIT, 70 * UNIT);
    run_plain("enable again", mtr_set(30, 5, 7, 50, 70, 1, 0, 0), 6030, SFU_STATUS_OK);
    expect_buckets("enable again", 30, 50 * UNIT, 70 * UNIT);
    run_packet("enabled drain", packet(6031, 0, 0, 1, 30, 50, SFU_GREEN), SFU_GREEN, 0, 1);
    expect_buckets("enabled drain", 30, 0, 20 * UNIT);

    run_plain("disable", mtr_set(30, 5, 7, 50, 70, 0, 0, 0), 6040, SFU_STATUS_OK);
    expect_buckets("disable", 30, 45, 20 * UNIT + 63);
    expect_value("disable flag", model.meter_of(30).enabled, 0);
    run_plain("enable once more", mtr_set(30, 5, 7, 50, 70, 1, 0, 0), 6050, SFU_STATUS_OK);
    expect_buckets("enable once more", 30, 50 * UNIT, 70 * UNIT);
    expect_value("enable flag", model.meter_of(30).enabled, 1);
  endtask

  // Saturation at the bursts and the largest products

  task automatic saturation();
    localparam bit [31:0] RATE_MAX = (32'd1 << 29) - 1;
    localparam longint unsigned TOP = 64'd1 << 46;
    model.reset();
    run_plain("largest set", mtr_set(40, RATE_MAX, RATE_MAX, 1 << 24, 1 << 24, 1, 0, 1), 7000,
              SFU_STATUS_OK);
    expect_buckets("largest set", 40, TOP, TOP);
    run_packet("largest packet", packet(7001, 0, 0, 1, 40, 16383, SFU_GREEN), SFU_GREEN, 0, 1);
    expect_buckets("largest packet", 40, 64'd70300028895232, 64'd70300028895232);
    expect_read("saturated", 40, 8001, RATE_MAX, RATE_MAX, 1 << 24, 1 << 24, 1, 0, TOP, TOP);
    run_packet("largest again", packet(8002, 0, 0, 1, 40, 16383, SFU_GREEN), SFU_GREEN, 0, 1);
    expect_read("one cycle short", 40, 8003, RATE_MAX, RATE_MAX, 1 << 24, 1 << 24, 1, 0,
                64'd70300565766143, 64'd70300565766143);

    // Elapsed 2^T - 1 from timestamp 0 at the largest rate
    run_plain("longest refill", mtr_set(41, RATE_MAX, RATE_MAX, 1 << 24, 1, 0, 0, 0),
              32'((64'd1 << SFU_TS_BITS) - 1), SFU_STATUS_OK);
    expect_buckets("longest refill", 41, NARROW ? 64'd35183835152385 : TOP, UNIT);
  endtask

  // Elapsed wraps at 2^T

  task automatic elapsed_wrap();
    model.reset();
    run_plain("wrap set", mtr_set(50, 3, 4, 1 << 24, 1 << 24, 0, 0, 0), 10000, SFU_STATUS_OK);
    expect_buckets("wrap set", 50, 30000, 40000);
    // 65,836 cycles later, which is 300 at the narrow timestamp size
    expect_read("wrap 65836", 50, 75836, 3, 4, 1 << 24, 1 << 24, 0, 0, NARROW ? 30900 : 227508,
                NARROW ? 41200 : 303344);
    // 2^16 cycles later, which is none at the narrow timestamp size
    expect_read("wrap 65536", 50, 141372, 3, 4, 1 << 24, 1 << 24, 0, 0, NARROW ? 30900 : 424116,
                NARROW ? 41200 : 565488);
    // A stamp below the timestamp
    expect_read("wrap back", 50, 100, 3, 4, 1 << 24, 1 << 24, 0, 0,
                NARROW ? 196908 : 64'd12884902188, NARROW ? 262544 : 64'd17179869584);
    model.refresh(165636, 50);
    expect_value("refresh timestamp", model.meter_of(50).ts, NARROW ? 34564 : 165636);
    expect_buckets("refresh", 50, NARROW ? 196908 + 3 * 34464 : 64'd12884902188 + 3 * 165536,
                   NARROW ? 262544 + 4 * 34464 : 64'd17179869584 + 4 * 165536);
  endtask

  // Counters, clear and wrap

  task automatic counters();
    model.reset();
    run_packet("count 1", packet(3000, 1, 3, 0, 0, 100, SFU_GREEN), SFU_GREEN, 1, 0);
    run_packet("count 2", packet(3001, 1, 3, 0, 0, 200, SFU_YELLOW), SFU_YELLOW, 1, 0);
    run_packet("count 3", packet(3002, 1, 3, 0, 0, 300, SFU_RED), SFU_RED, 1, 0);
    run_packet("not counted", packet(3003, 0, 3, 0, 0, 300, SFU_RED), SFU_RED, 0, 0);
    expect_counter("read clear", 3, 3004, 1, 3, 600);
    expect_value("cleared packets", model.packets_of(3), 0);
    run_packet("count 4", packet(3005, 1, 3, 0, 0, 64, SFU_GREEN), SFU_GREEN, 1, 0);
    run_packet("count 5", packet(3006, 1, 3, 0, 0, 1, SFU_GREEN), SFU_GREEN, 1, 0);
    expect_counter("read", 3, 3007, 0, 2, 65);
    expect_counter("read again", 3, 3008, 0, 2, 65);
    expect_counter("other counter", 4, 3009, 0, 0, 0);

    run_plain("write", ctr_write(3, '1, -64'd10), 3010, SFU_STATUS_OK);
    expect_counter("written", 3, 3011, 0, 64'hffff_ffff_ffff_ffff, 64'hffff_ffff_ffff_fff6);
    run_packet("wrap", packet(3012, 1, 3, 0, 0, 20, SFU_GREEN), SFU_GREEN, 1, 0);
    expect_counter("wrapped", 3, 3013, 1, 0, 10);
    expect_counter("last index", SFU_COUNTERS - 1, 3014, 0, 0, 0);
  endtask

  // BADCMD, every BADARG and the limits just inside them

  task automatic argument_checks();
    localparam bit [31:0] RATE_MAX = (32'd1 << 29) - 1;
    localparam bit [31:0] BURST_MAX = 32'd1 << 24;
    sfu_meter_t saved;
    model.reset();
    run_plain("set before checks", mtr_set(60, 10, 20, 30, 40, 1, 1, 1), 4000, SFU_STATUS_OK);
    saved = model.meter_of(60);

    for (int opcode = 0; opcode < 16; opcode++) begin
      if (opcode >= 1 && opcode <= 4) continue;
      run_plain($sformatf("opcode %0d", opcode), desc(4'(opcode), 60), 4001, SFU_STATUS_BADCMD);
    end

    run_plain("CTR_READ index C", ctr_read(SFU_COUNTERS, 1), 4002, SFU_STATUS_BADARG);
    run_plain("CTR_READ index 0xffff", ctr_read(16'hffff, 0), 4002, SFU_STATUS_BADARG);
    run_plain("CTR_WRITE index C", ctr_write(SFU_COUNTERS, 1, 1), 4002, SFU_STATUS_BADARG);
    run_plain("MTR_READ index M", desc(SFU_OP_MTR_READ, SFU_METERS), 4002, SFU_STATUS_BADARG);
    run_plain("MTR_SET index M", mtr_set(SFU_METERS, 1, 1, 1, 1, 1, 0, 1), 4002, SFU_STATUS_BADARG);
    run_plain("MTR_SET CIR 2^29", mtr_set(60, RATE_MAX + 1, RATE_MAX + 1, 1, 1, 1, 0, 1), 4002,
              SFU_STATUS_BADARG);
    run_plain("MTR_SET PIR 2^29", mtr_set(60, 1, RATE_MAX + 1, 1, 1, 1, 0, 1), 4002,
              SFU_STATUS_BADARG);
    run_plain("MTR_SET CBS 2^24 + 1", mtr_set(60, 1, 1, BURST_MAX + 1, 1, 1, 0, 1), 4002,
              SFU_STATUS_BADARG);
    run_plain("MTR_SET PBS 2^24 + 1", mtr_set(60, 1, 1, 1, BURST_MAX + 1, 1, 0, 1), 4002,
              SFU_STATUS_BADARG);
    run_plain("MTR_SET PIR below CIR", mtr_set(60, 11, 10, 1, 1, 1, 0, 1), 4002, SFU_STATUS_BADARG);
    run_plain("MTR_SET CBS 2^32 - 1", mtr_set(60, 1, 1, '1, 1, 1, 0, 1), 4002, SFU_STATUS_BADARG);
    checks++;
    if (model.meter_of(60) != saved) fail("a refused MTR_SET changed its meter");
    expect_value("refused CTR_WRITE", model.packets_of(0), 0);

    // Unused fields are ignored, and the limits themselves pass
    begin
      sfu_desc_t d;
      d = ctr_write(SFU_COUNTERS - 1, 5, 6);
      d.clear = 1;
      d.fill = 1;
      d.cir = '1;
      d.pir = 0;
      d.cbs = '1;
      run_plain("unused fields", d, 4003, SFU_STATUS_OK);
      expect_counter("unused fields", SFU_COUNTERS - 1, 4004, 0, 5, 6);
    end
    run_plain("limits", mtr_set(SFU_METERS - 1, RATE_MAX, RATE_MAX, BURST_MAX, BURST_MAX, 1, 0, 1),
              4005, SFU_STATUS_OK);
    run_plain("PIR equal CIR", mtr_set(61, 7, 7, 0, 0, 1, 0, 0), 4006, SFU_STATUS_OK);
  endtask

  // Init-time packets

  task automatic init_time();
    sfu_pkt_t p;
    sfu_result_t got;
    model.reset();
    run_plain("init set", mtr_set(70, 0, 0, 10, 10, 1, 1, 1), 9000, SFU_STATUS_OK);
    for (int color = 0; color < 4; color++) begin
      p   = packet(color, 1, 70, 1, 70, 100, 2'(color));
      got = model.packet(p, 1);
      checks++;
      if (got != result(2'(color), p.tag, 0, 0))
        fail($sformatf(
             "init-time packet of pre-color %0d: got color %0d counted %0d metered %0d",
             color,
             got.color,
             got.counted,
             got.metered
             ));
    end
    expect_value("init count", model.global_counts().init, 4);
    expect_value("init counter", model.packets_of(70), 0);
    expect_buckets("init meter", 70, 10 * UNIT, 10 * UNIT);
    expect_value("init red count", model.global_counts().red, 0);
  endtask

  // Scoreboard driven as the monitors would, with every result and completion
  // given as worked by hand

  dem_sfu_scoreboard sb;
  longint stamp_next;
  sfu_result_t outputs[$];
  longint output_due[$];
  int packets_fed;

  function automatic void sb_start(bit quiet);
    sb = new();
    sb.quiet = quiet;
    sb.reset_released();
    stamp_next = 0;
    outputs.delete();
    output_due.delete();
    packets_fed = 0;
  endfunction

  // One accept edge, and the result due at it
  function automatic void sb_cycle(bit valid, sfu_pkt_t p, sfu_result_t want);
    sb.input_cycle(32'(stamp_next), valid, p);
    if (valid) begin
      outputs.push_back(want);
      output_due.push_back(stamp_next + SFU_LATENCY);
      packets_fed++;
    end
    while (output_due.size() != 0 && output_due[0] <= stamp_next) begin
      sb.output_seen(outputs.pop_front());
      void'(output_due.pop_front());
    end
    stamp_next++;
  endfunction

  function automatic void sb_idle(int cycles);
    sfu_pkt_t blank;
    sfu_result_t none;
    blank = '{default: '0};
    none  = '{default: '0};
    repeat (cycles) sb_cycle(0, blank, none);
  endfunction

  // Counter-only packet, its result the pre-color and counted
  function automatic void sb_count(int index, int length, bit [1:0] color);
    sfu_pkt_t p;
    p = packet(32'(stamp_next), 1, index, 0, 0, length, color);
    sb_cycle(1, p, result(color, p.tag, 1, 0));
  endfunction

  function automatic void sb_flush();
    sb_idle(SFU_LATENCY + 1);
  endfunction

  // Completion as software would read it
  function automatic sfu_cpl_t cpl(sfu_desc_t d, bit [3:0] status, longint stamp);
    sfu_cpl_t c;
    c = '{default: '0};
    c.tag = d.tag;
    c.opcode = d.opcode;
    c.status = status;
    c.stamp = 32'(stamp);
    return c;
  endfunction

  function automatic sfu_cpl_t ctr_cpl(sfu_desc_t d, longint stamp, longint unsigned packets,
                                       longint unsigned bytes);
    sfu_cpl_t c;
    c = cpl(d, SFU_STATUS_OK, stamp);
    c.packets = packets;
    c.bytes = bytes;
    return c;
  endfunction

  task automatic scoreboard_stream();
    sfu_desc_t a;
    sfu_desc_t b;
    sfu_desc_t c;
    sfu_desc_t d;
    sfu_desc_t e;
    sfu_desc_t f;
    sfu_desc_t x;
    sfu_cpl_t read_e;
    sfu_pkt_t p;
    sfu_counts_t counts;
    sfu_result_t none;
    int init_packets;
    none = '{default: '0};

    sb_start(0);
    a = ctr_read(5, 0);
    x = desc(4'd7, 5);
    b = mtr_set(6, 0, 0, 0, 100, 1, 0, 1);
    c = ctr_read(5, 1);
    d = ctr_read(5, 0);
    e = desc(SFU_OP_MTR_READ, 6);
    f = ctr_read(7, 0);

    // Init-time packets, every fourth cycle idle, and two doorbells meanwhile
    init_packets = 0;
    for (int s = 0; s < I; s++) begin
      if (s % 4 == 2) begin
        sb_idle(1);
      end else begin
        p = packet(s, 1, 5, 1, 5, 64, 2'(s % 4));
        sb_cycle(1, p, result(2'(s % 4), p.tag, 0, 0));
        init_packets++;
      end
      if (s == 10) sb.doorbell(a, 10);
      if (s == 20) sb.doorbell(x, 20);
    end

    // REFRESH of meter 0, then A
    sb_idle(2);
    for (int length = 10; length <= 40; length += 10) begin
      p = packet(32'(stamp_next), 1, 5, 1, 6, length, SFU_YELLOW);
      sb_cycle(1, p, result(SFU_YELLOW, p.tag, 1, 0));
      if (stamp_next == I + 4) sb.doorbell(b, I + 3);
    end

    // B enables meter 6 with an empty committed bucket and 100 bytes peak
    sb_idle(1);
    for (int k = 7; k <= 9; k++) begin
      p = packet(32'(stamp_next), 1, 5, 1, 6, 50, SFU_GREEN);
      sb_cycle(1, p, result(k == 9 ? SFU_RED : SFU_YELLOW, p.tag, 1, 1));
    end

    // Narrow: REFRESH of meter 1, due at I + 8, here
    sb_idle(1);
    sb.doorbell(c, I + 10);
    for (int k = 11; k <= 15; k++) sb_count(5, 1, SFU_RED);

    // Narrow: REFRESH of meter 2, then C. Full: C.
    sb_idle(2);
    for (int k = 18; k <= 32; k++) begin
      sb_count(5, 2, SFU_GREEN);
      if (k == 30) sb.doorbell(d, I + 30);
    end

    // Narrow: the REFRESH due at I + 24 takes I + 33 with meter 3 and the one
    // due at I + 32 is dropped. D at I + 33 (full) or I + 34 (narrow).
    sb_idle(2);
    for (int k = 35; k <= 40; k++) begin
      sb_count(7, 3, SFU_GREEN);
      if (k == 36) sb.doorbell(e, I + 36);
    end

    // Narrow: REFRESH of meter 4, due at I + 40, then E. Full: E.
    sb_idle(2);
    for (int k = 43; k <= 50; k++) sb_count(7, 3, SFU_GREEN);
    sb.doorbell(f, I + 50);

    expect_value("stream results waiting", sb.observed.size() > 0, 1);
    sb.completion(cpl(x, SFU_STATUS_BADCMD, 0));
    sb.completion(ctr_cpl(a, I + 1, 0, 0));
    sb.completion(cpl(b, SFU_STATUS_OK, I + 6));
    sb.completion(ctr_cpl(c, NARROW ? I + 17 : I + 16, 12, 255));
    sb.completion(ctr_cpl(d, NARROW ? I + 34 : I + 33, 15, 30));
    read_e = cpl(e, SFU_STATUS_OK, NARROW ? I + 42 : I + 41);
    read_e.enable = 1;
    read_e.pbs = 100;
    sb.completion(read_e);

    // F takes I + 52, two cycles after its doorbell, and software reads it
    // long after. Narrow: REFRESH of meter 5 at I + 51, then one every 8.
    sb_idle(300);
    sb.completion(ctr_cpl(f, I + 52, 14, 42));
    sb_flush();

    counts = sb.predicted_counts();
    expect_value("stream init count", counts.init, init_packets);
    expect_value("stream green count", counts.green, 0);
    expect_value("stream yellow count", counts.yellow, 2);
    expect_value("stream red count", counts.red, 1);
    expect_value("stream drops", sb.predicted_refresh_drops(), NARROW ? 1 : 0);
    expect_value("stream next meter", sb.next_refresh_meter(), NARROW ? 44 : 1);
    expect_value("stream REFRESH of meter 0", sb.model.meter_of(0).ts, sfu_ts_t'(I));
    if (NARROW) begin
      expect_value("stream REFRESH of meter 2", sb.model.meter_of(2).ts, sfu_ts_t'(I + 16));
      expect_value("stream REFRESH of meter 3", sb.model.meter_of(3).ts, sfu_ts_t'(I + 33));
    end
    expect_value("stream counter 7", sb.model.packets_of(7), 14);
    sb.check_final();
    expect_value("stream scoreboard errors", sb.errors, 0);
    expect_value("stream packets checked", sb.packets_checked, packets_fed);
    expect_value("stream operations checked", sb.operations_checked, 7);
    expect_value("stream refreshes", sb.refreshes_checked, NARROW ? 44 : 1);
  endtask

  // The REFRESH walk wraps at M, at the narrow timestamp size only, where it
  // takes M * P = 8,192 cycles
  task automatic scoreboard_walk();
    if (!NARROW) begin
      $display("dem_sfu_model_selftest: REFRESH walk past M runs at the narrow size only");
      return;
    end
    sb_start(0);
    sb_idle(I + SFU_METERS * P + 1);
    expect_value("walk settled", sb.settle(), 1);
    expect_value("walk REFRESHes", sb.refreshes_checked, SFU_METERS + 1);
    expect_value("walk next meter", sb.next_refresh_meter(), 1);
    expect_value("walk meter 0 again", sb.model.meter_of(0).ts, sfu_ts_t'(I + SFU_METERS * P));
    expect_value("walk meter 1", sb.model.meter_of(1).ts, sfu_ts_t'(I + P));
    sb.check_final();
    expect_value("walk scoreboard errors", sb.errors, 0);
  endtask

  // Reset in mid-traffic drops the results in flight and starts again
  task automatic scoreboard_reset();
    sfu_desc_t write;
    sfu_desc_t set;
    sfu_pkt_t p;
    longint unsigned checked;
    write = ctr_write(2, 100, 100);
    set   = mtr_set(3, 0, 0, 0, 0, 1, 0, 1);

    // A CTR_WRITE in flight loses its completion, and the results after it
    // are still checked
    sb_start(0);
    sb_idle(I + 1);
    for (int k = 1; k <= 10; k++) sb_count(2, 10, SFU_GREEN);
    sb.doorbell(write, I + 10);
    sb_idle(1);
    for (int k = 12; k <= 21; k++) sb_count(2, 10, SFU_GREEN);
    outputs.delete();
    output_due.delete();
    sb.reset_released();
    stamp_next = 0;
    expect_value("reset errors", sb.errors, 0);
    expect_value("reset packets checked", sb.packets_checked, 12);
    expect_value("reset unchecked", sb.unchecked, 0);

    // The first packet after init, in the slot its REFRESH would take
    sb_idle(I);
    sb_count(2, 10, SFU_GREEN);
    sb_flush();
    expect_value("reset counter", sb.model.packets_of(2), 1);
    expect_value("reset REFRESH late", sb.model.meter_of(0).ts, sfu_ts_t'(I + 1));

    // An MTR_SET that lost its completion leaves the packets on its meter
    // unchecked and no others
    sb.doorbell(set, 32'(stamp_next - 1));
    sb_idle(2);
    for (int k = 0; k < 6; k++) begin
      sb_count(3, 1, SFU_GREEN);
      p = packet(32'(stamp_next), 0, 0, 1, 3, 1, SFU_YELLOW);
      sb_cycle(1, p, result(SFU_YELLOW, p.tag, 0, 0));
    end
    sb_count(4, 1, SFU_GREEN);
    p = packet(32'(stamp_next), 0, 0, 1, 5, 1, SFU_YELLOW);
    sb_cycle(1, p, result(SFU_RED, p.tag, 0, 0));
    sb_flush();
    checked  = sb.packets_checked;
    sb.quiet = 1;
    sb.reset_released();
    stamp_next = 0;
    expect_value("reset after MTR_SET checked", sb.packets_checked - checked, 6 + 2);
    expect_value("reset after MTR_SET unchecked", sb.unchecked, 6);
    expect_value("reset after MTR_SET fault on meter 5", sb.errors, 1);
    sb.check_final();
    expect_value("after reset errors", sb.errors, 1);
  endtask

  // Faults the scoreboard must find, one in each case

  function automatic void expect_fault(string what);
    sb_flush();
    sb.check_final();
    checks++;
    if (sb.errors != 1)
      fail($sformatf("scoreboard case %s: %0d errors, expected 1", what, sb.errors));
  endfunction

  task automatic scoreboard_faults();
    sfu_desc_t d;
    sfu_desc_t other;
    sfu_pkt_t  p;

    $display("dem_sfu_model_selftest: scoreboard cases with one fault each follow");

    sb_start(1);
    sb_idle(I + 1);
    p = packet(32'(stamp_next), 1, 0, 0, 0, 5, SFU_GREEN);
    sb_cycle(1, p, result(SFU_RED, p.tag, 1, 0));
    expect_fault("wrong color");

    sb_start(1);
    sb_idle(I + 1);
    p = packet(32'(stamp_next), 1, 0, 0, 0, 5, SFU_GREEN);
    sb_cycle(1, p, result(SFU_GREEN, p.tag, 1, 0));
    outputs.delete();
    output_due.delete();
    expect_fault("missing result");

    sb_start(1);
    d = ctr_read(0, 0);
    sb_idle(I + 1);
    sb.doorbell(d, I);
    sb_count(0, 1, SFU_GREEN);
    sb_count(0, 1, SFU_GREEN);
    sb_idle(1);
    sb.completion(ctr_cpl(d, I + 2, 2, 2));
    expect_fault("operation in a packet slot");

    sb_start(1);
    d = ctr_read(0, 0);
    sb_idle(5);
    sb.doorbell(d, 5);
    sb_idle(I - 5 + 2);
    sb.completion(ctr_cpl(d, I, 0, 0));
    expect_fault("operation in a REFRESH slot");

    sb_start(1);
    d = ctr_read(0, 0);
    sb_idle(I + 4);
    sb.doorbell(d, I + 4);
    sb_idle(3);
    sb.completion(ctr_cpl(d, I + 5, 0, 0));
    expect_fault("operation before its doorbell");

    sb_start(1);
    d = ctr_read(0, 0);
    other = ctr_read(1, 0);
    sb_idle(I + 2);
    sb.doorbell(d, I + 1);
    sb.doorbell(other, I + 2);
    sb_idle(4);
    sb.completion(ctr_cpl(d, I + 5, 0, 0));
    sb.completion(ctr_cpl(other, I + 4, 0, 0));
    expect_fault("operations out of doorbell order");

    sb_start(1);
    d = ctr_read(SFU_COUNTERS, 0);
    sb_idle(I + 2);
    sb.doorbell(d, I + 1);
    sb.completion(cpl(d, SFU_STATUS_BADARG, I + 1));
    expect_fault("BADARG with a stamp");

    sb_start(1);
    d = ctr_read(0, 0);
    sb_idle(I + 1);
    sb_count(0, 7, SFU_GREEN);
    sb.doorbell(d, I + 1);
    sb_idle(2);
    sb.completion(ctr_cpl(d, I + 3, 2, 7));
    expect_fault("wrong count");

    sb_start(1);
    d = mtr_set(0, 1, 1, 1, 1, 1, 0, 0);
    sb_idle(I + 2);
    sb.doorbell(d, I + 1);
    sb.completion(cpl(d, SFU_STATUS_BADARG, 0));
    expect_fault("valid descriptor refused");

    sb_start(1);
    d = ctr_read(0, 0);
    sb_idle(I + 4);
    for (int k = 0; k < sb.doorbell_lag; k++) sb_count(0, 1, SFU_GREEN);
    sb.doorbell(d, I + 1);
    sb.completion(ctr_cpl(d, I + 3, 0, 0));
    expect_fault("doorbell reported after its slots");

    sb_start(1);
    d = ctr_read(0, 0);
    sb_idle(I + 4);
    sb.completion(ctr_cpl(d, I + 3, 0, 0));
    expect_fault("completion with no doorbell");

    sb_start(1);
    d = ctr_read(0, 0);
    sb_idle(I + 4);
    sb.doorbell(d, I + 1);
    expect_fault("no completion");

    sb_start(1);
    d = ctr_read(0, 0);
    other = desc(4'd0, 0);
    sb_idle(I + 2);
    sb.doorbell(other, I + 1);
    sb.doorbell(d, I + 2);
    sb_idle(3);
    sb.completion(ctr_cpl(d, I + 4, 0, 0));
    sb.completion(cpl(other, SFU_STATUS_BADCMD, 0));
    expect_fault("completion ahead of an earlier BADCMD's");

    sb_start(1);
    sb_idle(I + 1);
    for (int k = 0; k < 20; k++) sb_count(2, 10, SFU_GREEN);
    void'(outputs.pop_back());
    void'(output_due.pop_back());
    sb_idle(12);
    sb.reset_released();
    stamp_next = 0;
    expect_fault("result lost long before a reset");

  endtask

  initial begin
    faults = 0;
    checks = 0;
    next_tag = 16'h100;
    model = new();
    if (SFU_FRAC_BITS != 22) fail("the cases are worked for 22 fraction bits");
    worked_example();
    color_modes();
    meter_set();
    meter_enable();
    saturation();
    elapsed_wrap();
    counters();
    argument_checks();
    init_time();
    scoreboard_stream();
    scoreboard_walk();
    scoreboard_reset();
    scoreboard_faults();
    $display("dem_sfu_model_selftest: %0d model checks", checks);
    if (faults == 0) $display("dem_sfu_model_selftest: passed");
    else $display("dem_sfu_model_selftest: %0d failures", faults);
    $finish;
  end

endmodule
