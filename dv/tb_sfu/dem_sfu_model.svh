// Reference model of the stateful stage, one call per slot in stamp order

class dem_sfu_model;

  sfu_pkt_count_t ctr_packets[SFU_COUNTERS];
  sfu_byte_count_t ctr_bytes[SFU_COUNTERS];
  sfu_meter_t meters[SFU_METERS];
  sfu_counts_t counts;

  function new();
    reset();
  endfunction

  // State after initialisation
  function void reset();
    foreach (ctr_packets[i]) begin
      ctr_packets[i] = '0;
      ctr_bytes[i]   = '0;
    end
    foreach (meters[i]) meters[i] = '{default: '0};
    counts = '{default: 0};
  endfunction

  static function sfu_tokens_t full_bucket(bit [31:0] burst);
    return sfu_tokens_t'(burst) << SFU_FRAC_BITS;
  endfunction

  static function sfu_tokens_t refill(sfu_tokens_t tokens, bit [31:0] rate, bit [31:0] burst,
                                      sfu_ts_t elapsed);
    sfu_tokens_t sum;
    sfu_tokens_t limit;
    sum   = tokens + sfu_tokens_t'(rate) * sfu_tokens_t'(elapsed);
    limit = full_bucket(burst);
    return sum < limit ? sum : limit;
  endfunction

  // Refill a meter to now and take the slot's timestamp
  function void refill_meter(int index, bit [31:0] stamp);
    sfu_ts_t now;
    sfu_ts_t elapsed;
    now = sfu_ts_t'(stamp);
    elapsed = now - meters[index].ts;
    meters[index].tc = refill(meters[index].tc, meters[index].cir, meters[index].cbs, elapsed);
    meters[index].tp = refill(meters[index].tp, meters[index].pir, meters[index].pbs, elapsed);
    meters[index].ts = now;
  endfunction

  // Packets

  function sfu_result_t packet(sfu_pkt_t p, bit init_time);
    sfu_result_t r;
    sfu_tokens_t need;
    r.color = p.color;
    r.tag = p.tag;
    r.counted = 0;
    r.metered = 0;
    if (init_time) begin
      counts.init++;
      return r;
    end

    if (p.ctr_en) begin
      ctr_packets[p.ctr_index] += 1'b1;
      ctr_bytes[p.ctr_index] += sfu_byte_count_t'(p.length);
      r.counted = 1;
    end

    if (p.mtr_en) begin
      refill_meter(int'(p.mtr_index), p.stamp);
      if (meters[p.mtr_index].enabled) begin
        need = sfu_tokens_t'(p.length) << SFU_FRAC_BITS;
        if (meters[p.mtr_index].aware && p.color[1]) r.color = SFU_RED;
        else if (meters[p.mtr_index].tp < need) r.color = SFU_RED;
        else if (meters[p.mtr_index].aware && p.color == SFU_YELLOW) r.color = SFU_YELLOW;
        else if (meters[p.mtr_index].tc < need) r.color = SFU_YELLOW;
        else r.color = SFU_GREEN;

        if (r.color == SFU_GREEN) begin
          meters[p.mtr_index].tc -= need;
          meters[p.mtr_index].tp -= need;
          counts.green++;
        end else if (r.color == SFU_YELLOW) begin
          meters[p.mtr_index].tp -= need;
          counts.yellow++;
        end else begin
          counts.red++;
        end
        r.metered = 1;
      end
    end
    return r;
  endfunction

  // Software operations

  // Status an operation gets from its descriptor alone
  static function bit [3:0] check(sfu_desc_t d);
    case (d.opcode)
      SFU_OP_CTR_READ, SFU_OP_CTR_WRITE: begin
        if (int'(d.index) >= SFU_COUNTERS) return SFU_STATUS_BADARG;
      end
      SFU_OP_MTR_READ: begin
        if (int'(d.index) >= SFU_METERS) return SFU_STATUS_BADARG;
      end
      SFU_OP_MTR_SET: begin
        if (int'(d.index) >= SFU_METERS) return SFU_STATUS_BADARG;
        if (d.cir >= SFU_RATE_LIMIT || d.pir >= SFU_RATE_LIMIT) return SFU_STATUS_BADARG;
        if (d.cbs > SFU_BURST_MAX || d.pbs > SFU_BURST_MAX) return SFU_STATUS_BADARG;
        if (d.pir < d.cir) return SFU_STATUS_BADARG;
      end
      default: return SFU_STATUS_BADCMD;
    endcase
    return SFU_STATUS_OK;
  endfunction

  // Run an operation in the slot with this stamp. BADCMD and BADARG change
  // nothing and take no slot, so their stamp is 0.
  function sfu_cpl_t op(sfu_desc_t d, bit [31:0] stamp);
    sfu_cpl_t c;
    int index;
    sfu_ts_t elapsed;
    c = '{default: '0};
    c.tag = d.tag;
    c.opcode = d.opcode;
    c.status = check(d);
    if (c.status != SFU_STATUS_OK) return c;
    c.stamp = stamp;
    index   = int'(d.index);

    case (d.opcode)
      SFU_OP_CTR_READ: begin
        c.packets = 64'(ctr_packets[index]);
        c.bytes   = 64'(ctr_bytes[index]);
        if (d.clear) begin
          ctr_packets[index] = '0;
          ctr_bytes[index]   = '0;
        end
      end

      SFU_OP_CTR_WRITE: begin
        ctr_packets[index] = sfu_pkt_count_t'(d.packets);
        ctr_bytes[index]   = sfu_byte_count_t'(d.bytes);
      end

      SFU_OP_MTR_SET: begin
        elapsed = sfu_ts_t'(stamp) - meters[index].ts;
        meters[index].cir = d.cir;
        meters[index].pir = d.pir;
        meters[index].cbs = d.cbs;
        meters[index].pbs = d.pbs;
        meters[index].enable = d.enable;
        meters[index].aware = d.aware;
        if (d.fill || (d.enable && !meters[index].enabled)) begin
          meters[index].tc = full_bucket(d.cbs);
          meters[index].tp = full_bucket(d.pbs);
        end else begin
          meters[index].tc = refill(meters[index].tc, d.cir, d.cbs, elapsed);
          meters[index].tp = refill(meters[index].tp, d.pir, d.pbs, elapsed);
        end
        meters[index].ts = sfu_ts_t'(stamp);
        meters[index].enabled = d.enable;
      end

      SFU_OP_MTR_READ: begin
        refill_meter(index, stamp);
        c.cir = meters[index].cir;
        c.pir = meters[index].pir;
        c.cbs = meters[index].cbs;
        c.pbs = meters[index].pbs;
        c.enable = meters[index].enable;
        c.aware = meters[index].aware;
        c.tc = 47'(meters[index].tc);
        c.tp = 47'(meters[index].tp);
      end

      default: ;
    endcase
    return c;
  endfunction

  // REFRESH of one meter
  function void refresh(bit [31:0] stamp, int meter);
    refill_meter(meter, stamp);
  endfunction

  // Accessors for tests

  function bit [63:0] packets_of(int index);
    return 64'(ctr_packets[index]);
  endfunction

  function bit [63:0] bytes_of(int index);
    return 64'(ctr_bytes[index]);
  endfunction

  function sfu_meter_t meter_of(int index);
    return meters[index];
  endfunction

  function sfu_counts_t global_counts();
    return counts;
  endfunction

endclass
