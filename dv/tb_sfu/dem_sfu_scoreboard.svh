// Scoreboard of the stateful stage: slots in stamp order through the model

typedef enum bit [1:0] {
  SFU_SLOT_PACKET,
  SFU_SLOT_REFRESH,
  SFU_SLOT_FREE
} sfu_slot_kind_e;

// One slot since the last reset, numbered from the edge with stamp 0
typedef struct {
  longint number;
  sfu_slot_kind_e kind;
  sfu_pkt_t packet;
  int meter;
} sfu_slot_t;

// A doorbelled operation and its completion once software has read it
typedef struct {
  sfu_desc_t desc;
  longint doorbell;
  bit [3:0] status;
  bit late;
  bit known;
  longint number;
  sfu_cpl_t got;
} sfu_op_t;

// A predicted result waiting for the output port
typedef struct {
  bit [31:0]   stamp;
  sfu_result_t result;
} sfu_expect_t;

// The model holds the state of the last slot applied. Slots wait behind a
// free idle cycle that an operation could still take, so tests that read the
// model directly call settle() first.
class dem_sfu_scoreboard;

  localparam longint INIT_LENGTH = longint'(SFU_INIT_LENGTH);
  localparam longint unsigned METERS = longint'(SFU_METERS);

  dem_sfu_model model;

  int errors;
  longint unsigned packets_checked;
  longint unsigned operations_checked;
  longint unsigned refreshes_checked;
  longint unsigned unchecked;

  // Negative tests of the scoreboard itself count errors without $error
  bit quiet;
  int max_messages = 50;

  // Cycles a doorbell may be reported after its perform edge. A free idle
  // cycle is held back this long, because an operation could still take it.
  int doorbell_lag = 256;

  // Refresh walk
  bit refresh_waiting;
  longint unsigned refresh_runs;
  longint unsigned refresh_drops;

  // Slots and results not yet matched
  sfu_slot_t slots[$];
  sfu_expect_t expected[$];
  sfu_result_t observed[$];
  int queued_packets;

  // Operations in doorbell order, the first known_ops of valid with their
  // completion read
  sfu_op_t valid[$];
  sfu_op_t invalid[$];
  int known_ops;

  longint next_number;
  longint last_doorbell;
  longint last_free_passed;
  longint last_op_number;

  function new();
    model = new();
    clear();
  endfunction

  function void clear();
    model.reset();
    refresh_waiting = 0;
    refresh_runs = 0;
    refresh_drops = 0;
    slots.delete();
    expected.delete();
    observed.delete();
    queued_packets = 0;
    valid.delete();
    invalid.delete();
    known_ops = 0;
    next_number = 0;
    last_doorbell = -2;
    last_free_passed = -1;
    last_op_number = -1;
  endfunction

  function void error(string message);
    errors++;
    if (errors > max_messages) return;
    if (quiet) $display("dem_sfu_scoreboard: error: %s", message);
    else $error("dem_sfu_scoreboard: %s", message);
  endfunction

  // Slot number of a 32-bit stamp, taken as the nearest to the input count
  function longint number_of(bit [31:0] stamp);
    int signed distance;
    distance = int'(stamp - next_number[31:0]);
    return next_number + longint'(distance);
  endfunction

  // Ports

  // Internal reset released, before the edge with stamp 0. Packets in flight
  // at the reset have no result, and everything else starts again.
  function void reset_released();
    void'(settle_all(1));
    if (queued_packets != 0) apply_uncertain();
    else if (observed.size() != 0)
      error($sformatf("%0d results seen with no packet for them", observed.size()));
    foreach (expected[i]) begin
      if (number_of(expected[i].stamp) < next_number - longint'(SFU_LATENCY) - 2)
        error($sformatf("no result for the packet of stamp %0d before the reset", expected[i].stamp
              ));
    end
    clear();
  endfunction

  // Operations whose completion the reset lost may or may not have run. A
  // counter operation changes no result and a meter operation only those on
  // its meter, so we apply the slots without them and leave only the packets
  // on those meters unchecked.
  function void apply_uncertain();
    bit uncertain[int];
    sfu_slot_t slot;
    longint unsigned skipped;
    foreach (valid[i]) begin
      if (valid[i].desc.opcode inside {SFU_OP_MTR_SET, SFU_OP_MTR_READ})
        uncertain[int'(valid[i].desc.index)] = 1;
    end
    valid.delete();
    known_ops = 0;
    skipped   = 0;

    while (slots.size() != 0) begin
      slot = slots.pop_front();
      if (slot.kind == SFU_SLOT_REFRESH) begin
        model.refresh(slot.packet.stamp, slot.meter);
        refreshes_checked++;
      end else if (slot.kind == SFU_SLOT_PACKET) begin
        queued_packets--;
        if (slot.packet.mtr_en && uncertain.exists(int'(slot.packet.mtr_index))) begin
          skipped++;
          void'(model.packet(slot.packet, slot.number < INIT_LENGTH));
          if (observed.size() != 0) void'(observed.pop_front());
        end else begin
          apply_packet(slot.packet, slot.number < INIT_LENGTH);
        end
      end
    end

    if (skipped != 0) begin
      unchecked += skipped;
      $warning("dem_sfu_scoreboard: %0d packets before the reset left unchecked, %s", skipped,
               "because an operation on their meter lost its completion");
    end
    if (observed.size() != 0)
      error($sformatf("%0d results seen with no packet for them", observed.size()));
  endfunction

  // Every accept edge in order, valid low for an idle input cycle
  function void input_cycle(bit [31:0] stamp, bit valid_in, sfu_pkt_t p);
    sfu_slot_t slot;
    if (stamp != next_number[31:0])
      error($sformatf("input stamp %0d where %0d was next", stamp, next_number[31:0]));
    slot.number = next_number;
    slot.packet = p;
    slot.packet.stamp = next_number[31:0];
    slot.meter = 0;

    if (next_number >= INIT_LENGTH && next_number[SFU_REFRESH_EXP-1:0] == 0) begin
      if (refresh_waiting) refresh_drops++;
      else refresh_waiting = 1;
    end

    next_number++;
    if (valid_in) begin
      slot.kind = SFU_SLOT_PACKET;
      queued_packets++;
    end else if (refresh_waiting) begin
      slot.kind  = SFU_SLOT_REFRESH;
      slot.meter = int'(refresh_runs % METERS);
      refresh_runs++;
      refresh_waiting = 0;
    end else if (slot.number >= INIT_LENGTH) begin
      slot.kind = SFU_SLOT_FREE;
    end else begin
      return;
    end
    slots.push_back(slot);
    advance(0);
  endfunction

  // Every cycle with sfu_out_valid high, in order
  function void output_seen(sfu_result_t r);
    if (expected.size() != 0) compare_result(expected.pop_front(), r);
    else observed.push_back(r);
  endfunction

  // Doorbell answered OKAY, with the stamp of the edge ending its perform
  // cycle. It must be reported before input_cycle() has gone doorbell_lag
  // cycles past that edge, or before settle() passes a free idle cycle.
  function void doorbell(sfu_desc_t d, bit [31:0] stamp);
    sfu_op_t entry;
    entry = '{default: '0};
    entry.desc = d;
    entry.doorbell = number_of(stamp);
    entry.status = dem_sfu_model::check(d);
    if (entry.doorbell < last_doorbell)
      error($sformatf(
            "doorbell of stamp %0d reported after one of stamp %0d", stamp, last_doorbell[31:0]));
    if (entry.status == SFU_STATUS_OK && entry.doorbell + 2 <= last_free_passed) begin
      error($sformatf(
            "doorbell of stamp %0d reported after its free idle cycle %0d %s",
            stamp,
            last_free_passed[31:0],
            "was taken as empty"
            ));
      entry.late = 1;
    end
    last_doorbell = entry.doorbell;
    if (entry.status == SFU_STATUS_OK) valid.push_back(entry);
    else invalid.push_back(entry);
  endfunction

  // Completion as software read it: head registers, then CPL_POP
  function void completion(sfu_cpl_t c);
    bit bad;
    bit match_valid;
    bit match_invalid;
    bad = c.status != SFU_STATUS_OK;
    match_valid = known_ops < valid.size() && valid[known_ops].desc.tag == c.tag &&
        valid[known_ops].desc.opcode == c.opcode;
    match_invalid = invalid.size() != 0 && invalid[0].desc.tag == c.tag &&
        invalid[0].desc.opcode == c.opcode;

    if (match_invalid && (bad || !match_valid)) begin
      completed_invalid(c);
    end else if (match_valid) begin
      completed_valid(c);
    end else if (invalid.size() != 0 && (bad || known_ops == valid.size())) begin
      completed_invalid(c);
    end else if (known_ops < valid.size()) begin
      completed_valid(c);
    end else begin
      error($sformatf("completion of tag %0d, opcode %0d with no doorbell", c.tag, c.opcode));
    end
  endfunction

  function void completed_invalid(sfu_cpl_t c);
    sfu_op_t entry;
    entry = invalid.pop_front();
    compare_cpl(model.op(entry.desc, '0), c);
  endfunction

  function void completed_valid(sfu_cpl_t c);
    longint number;
    longint first;

    if (invalid.size() != 0 && invalid[0].doorbell <= valid[known_ops].doorbell)
      error($sformatf(
            "completion of tag %0d came before the earlier BADCMD or BADARG of tag %0d",
            c.tag,
            invalid[0].desc.tag
            ));

    // The stage refused a descriptor that passes the checks, so it took no slot
    if (c.status != SFU_STATUS_OK) begin
      error($sformatf(
            "tag %0d, opcode %0d answered with status %0d, expected OK", c.tag, c.opcode, c.status
            ));
      valid.delete(known_ops);
      advance(0);
      return;
    end

    number = number_of(c.stamp);
    first  = slots.size() != 0 ? slots[0].number : next_number;

    // Already reported late, and its slot has gone by
    if (valid[known_ops].late && number < first) begin
      valid.delete(known_ops);
      advance(0);
      return;
    end

    if (number < valid[known_ops].doorbell + 2 || number < INIT_LENGTH ||
        number <= last_op_number || number < first || number >= next_number) begin
      error($sformatf(
            "tag %0d, opcode %0d has stamp %0d, %s %0d, %s",
            c.tag,
            c.opcode,
            c.stamp,
            "doorbell at",
            valid[known_ops].doorbell[31:0],
            "outside the slots it can take"
            ));
      valid.delete(known_ops);
      advance(0);
      return;
    end

    valid[known_ops].known = 1;
    valid[known_ops].number = number;
    valid[known_ops].got = c;
    last_op_number = number;
    known_ops++;
    advance(0);
  endfunction

  // Slots in order

  // Apply every slot that no operation can still precede
  function void advance(bit ignore_lag);
    sfu_slot_t slot;
    while (slots.size() != 0) begin
      slot = slots[0];
      if (slot.kind == SFU_SLOT_FREE) begin
        if (!free_slot(slot.number, ignore_lag)) return;
      end else begin
        if (slot.kind == SFU_SLOT_PACKET) begin
          apply_packet(slot.packet, slot.number < INIT_LENGTH);
          queued_packets--;
        end else begin
          model.refresh(slot.packet.stamp, slot.meter);
          refreshes_checked++;
        end
        if (known_ops != 0 && valid[0].number == slot.number) begin
          error($sformatf(
                "tag %0d, opcode %0d has stamp %0d, a %s slot",
                valid[0].desc.tag,
                valid[0].desc.opcode,
                valid[0].got.stamp,
                slot.kind == SFU_SLOT_PACKET ? "packet" : "REFRESH"
                ));
          apply_op();
        end
      end
      void'(slots.pop_front());
    end
  endfunction

  // Whether a free idle cycle is settled, running the operation that took it
  function bit free_slot(longint number, bit ignore_lag);
    if (known_ops != 0) begin
      if (valid[0].number == number) apply_op();
      return 1;
    end
    if (valid.size() != 0 && valid[0].doorbell + 2 <= number) return 0;
    if (!ignore_lag && number >= last_doorbell + 2 && next_number < number + longint'(doorbell_lag))
      return 0;
    last_free_passed = number;
    return 1;
  endfunction

  function void apply_op();
    sfu_op_t entry;
    entry = valid.pop_front();
    known_ops--;
    compare_cpl(model.op(entry.desc, entry.got.stamp), entry.got);
  endfunction

  function void apply_packet(sfu_pkt_t p, bit init_time);
    sfu_expect_t entry;
    entry.stamp  = p.stamp;
    entry.result = model.packet(p, init_time);
    if (observed.size() != 0) compare_result(entry, observed.pop_front());
    else expected.push_back(entry);
  endfunction

  // Comparisons

  function void compare_result(sfu_expect_t want, sfu_result_t got);
    packets_checked++;
    if (got != want.result)
      error($sformatf(
            "packet of stamp %0d: got color %0d tag %0d counted %0d metered %0d, %s",
            want.stamp,
            got.color,
            got.tag,
            got.counted,
            got.metered,
            $sformatf(
                "expected color %0d tag %0d counted %0d metered %0d",
                want.result.color,
                want.result.tag,
                want.result.counted,
                want.result.metered
            )
            ));
  endfunction

  function void compare_cpl(sfu_cpl_t want, sfu_cpl_t got);
    string fields;
    operations_checked++;
    if (got == want) return;
    fields = "";
    if (got.tag != want.tag) fields = {fields, $sformatf(" tag %0d/%0d", got.tag, want.tag)};
    if (got.opcode != want.opcode)
      fields = {fields, $sformatf(" opcode %0d/%0d", got.opcode, want.opcode)};
    if (got.status != want.status)
      fields = {fields, $sformatf(" status %0d/%0d", got.status, want.status)};
    if (got.stamp != want.stamp)
      fields = {fields, $sformatf(" stamp %0d/%0d", got.stamp, want.stamp)};
    if (got.packets != want.packets)
      fields = {fields, $sformatf(" packets %0d/%0d", got.packets, want.packets)};
    if (got.bytes != want.bytes)
      fields = {fields, $sformatf(" bytes %0d/%0d", got.bytes, want.bytes)};
    if (got.cir != want.cir) fields = {fields, $sformatf(" cir %0d/%0d", got.cir, want.cir)};
    if (got.pir != want.pir) fields = {fields, $sformatf(" pir %0d/%0d", got.pir, want.pir)};
    if (got.cbs != want.cbs) fields = {fields, $sformatf(" cbs %0d/%0d", got.cbs, want.cbs)};
    if (got.pbs != want.pbs) fields = {fields, $sformatf(" pbs %0d/%0d", got.pbs, want.pbs)};
    if (got.enable != want.enable)
      fields = {fields, $sformatf(" enable %0d/%0d", got.enable, want.enable)};
    if (got.aware != want.aware)
      fields = {fields, $sformatf(" aware %0d/%0d", got.aware, want.aware)};
    if (got.tc != want.tc) fields = {fields, $sformatf(" tc %0d/%0d", got.tc, want.tc)};
    if (got.tp != want.tp) fields = {fields, $sformatf(" tp %0d/%0d", got.tp, want.tp)};
    error($sformatf(
          "completion of tag %0d, opcode %0d (got/expected):%s", want.tag, want.opcode, fields));
  endfunction

  // Results for tests

  // Apply every slot that waits only for the doorbell lag. Doorbells must all
  // have been reported. Returns 1 when every packet seen has been applied.
  function bit settle();
    return settle_all(0);
  endfunction

  function bit settle_all(bit quiet_wait);
    advance(1);
    if (queued_packets != 0 && !quiet_wait)
      error($sformatf(
            "%0d packets wait for the completion of tag %0d, opcode %0d",
            queued_packets,
            valid[0].desc.tag,
            valid[0].desc.opcode
            ));
    return queued_packets == 0;
  endfunction

  // Global counts as the CNT registers will show them once every result has left
  function sfu_counts_t predicted_counts();
    void'(settle());
    return model.global_counts();
  endfunction

  function longint unsigned predicted_refresh_drops();
    return refresh_drops;
  endfunction

  // STATUS fields
  function int next_refresh_meter();
    return int'(refresh_runs % METERS);
  endfunction

  function bit refresh_due();
    return refresh_waiting;
  endfunction

  function void no_completion(sfu_op_t entry);
    error($sformatf(
          "no completion for tag %0d, opcode %0d, doorbell at stamp %0d",
          entry.desc.tag,
          entry.desc.opcode,
          entry.doorbell[31:0]
          ));
  endfunction

  function void check_final();
    void'(settle());
    foreach (valid[i]) begin
      if (!valid[i].known) no_completion(valid[i]);
    end
    foreach (invalid[i]) begin
      no_completion(invalid[i]);
    end
    if (expected.size() != 0)
      error($sformatf(
            "%0d results never seen, the first of stamp %0d", expected.size(), expected[0].stamp));
    if (observed.size() != 0)
      error($sformatf("%0d results seen with no packet for them", observed.size()));
    $display("dem_sfu_scoreboard: %0d packets, %0d operations and %0d refreshes checked, %s",
             packets_checked, operations_checked, refreshes_checked,
             $sformatf("%0d refreshes dropped, %0d packets unchecked, %0d errors", refresh_drops,
                       unchecked, errors));
  endfunction

endclass
