// Records and the software view of a client's ring

class sx_tb_record;
  int                   client;
  longint               seq;
  bit     [RecordW-1:0] data;
  longint               landed_cycle;
  longint               written_cycle;

  function rec_type_e kind();
    return rec_type_e'(data[3:0]);
  endfunction

  function int chan();
    return int'(data[18:12]);
  endfunction

  function int gen();
    return int'(data[22:19]);
  endfunction

  function int epoch9();
    return int'(data[40:32]);
  endfunction

  function longint epoch();
    return longint'(data[63:32]);
  endfunction

  function longint skipped();
    return longint'(data[79:64]);
  endfunction

  function bit gap();
    return data[4];
  endfunction

  function bit invalid();
    return data[5];
  endfunction

  function bit span();
    return data[7];
  endfunction

  function int taps();
    return int'(data[11:9]);
  endfunction

  function event_kind_e event_kind();
    return event_kind_e'(data[11:8]);
  endfunction

  function longint event_count();
    return longint'(data[63:32]);
  endfunction

  function longint event_index();
    return longint'(data[103:64]);
  endfunction

  function longint tick_number();
    return longint'(data[63:32]);
  endfunction

  function longint tick_index();
    return longint'(data[103:64]);
  endfunction

  // Code phase of a tick record in chips
  function real tick_chips();
    return real'(data[141:128]) + real'(data[191:160]) / 4294967296.0;
  endfunction

  static function string describe_tick(bit [RecordW-1:0] data);
    return $sformatf(
        "tick %0d at %0d ch %0d gen %0d inv %0d gap %0d chip %0d frac 0x%08h sec %0d epoch %0d phase 0x%08h freq 0x%012h",
        data[63:32],
        data[103:64],
        data[18:12],
        data[22:19],
        data[5],
        data[4],
        data[141:128],
        data[191:160],
        data[203:192],
        data[255:224],
        data[287:256],
        data[335:288]
    );
  endfunction

  function string describe();
    case (kind())
      RecRawDump: begin
        return $sformatf(
            "raw dump ch %0d gen %0d epoch9 %0d N %0d inv %0d sat %0d span %0d part %0d gap %0d P(%0d,%0d)",
            chan(),
            gen(),
            epoch9(),
            taps(),
            data[5],
            data[6],
            data[7],
            data[8],
            data[4],
            $signed(
                data[80+48*taps()+:24]
            ),
            $signed(
                data[104+48*taps()+:24]
            )
        );
      end
      RecEvent: begin
        return $sformatf(
            "event kind %0d index %0d count %0d gap %0d",
            data[11:8],
            event_index(),
            event_count(),
            data[4]
        );
      end
      RecTick: return describe_tick(data);
      default: return $sformatf("record type %0d", data[3:0]);
    endcase
  endfunction
endclass

class sx_tb_ring_reader;
  sx_tb_axil bus;
  sx_tb_axi_mem mem;
  virtual sx_tb_ctl_if ctl;
  int client;
  bit [31:0] base;
  int log2_size;
  longint rd;
  bit running;
  int runs;
  bit enabled;
  int poll_cycles = 400;
  sx_tb_record records[$];

  function new(sx_tb_axil bus, sx_tb_axi_mem mem, virtual sx_tb_ctl_if ctl, int client);
    this.bus = bus;
    this.mem = mem;
    this.ctl = ctl;
    this.client = client;
  endfunction

  // Programs the ring and enables it
  task open(bit [31:0] ring_base, int ring_log2_size);
    base = ring_base;
    log2_size = ring_log2_size;
    rd = 0;
    bus.wr(AddrRingBase, ring_base);
    bus.wr(AddrRingSize, 32'(ring_log2_size));
    bus.wr(AddrRingRdptr, 32'h0);
    mem.ring_open(client, ring_base, ring_log2_size);
    bus.wr(AddrRingCtrl, 32'h1);
    enabled = 1'b1;
  endtask

  // Reads every record the hardware has exposed and hands the slots back
  task poll();
    bit [31:0] wrptr;
    bit [31:0] unread;
    longint avail;
    longint size = longint'(1) << log2_size;
    longint committed;
    int resp;
    if (!enabled) return;
    bus.read(AddrRingWrptr, wrptr, resp);
    if (resp == RespAborted) return;
    committed = mem.shadow[client].commit;
    sx_tb_log::check("ring pointer read", resp == RespOkay, $sformatf(
                     "client %0d RING_WRPTR response %0d", client, resp));
    unread = wrptr - 32'(rd);
    avail  = longint'(unread);
    sx_tb_log::check("ring occupancy", avail >= 0 && avail <= size, $sformatf(
                     "client %0d RING_WRPTR %0d with %0d read, ring of %0d", client, wrptr, rd, size
                     ));
    sx_tb_log::check("record landed before exposure", committed >= rd + avail, $sformatf(
                     "client %0d RING_WRPTR %0d but %0d bursts committed by OKAY responses",
                     client,
                     wrptr,
                     committed
                     ));
    if (avail <= 0 || avail > size || committed < rd + avail) return;
    for (longint k = 0; k < avail; k++) begin
      sx_tb_record record = new();
      bit [31:0] addr = base + 32'((rd % size) * 64);
      sx_tb_burst burst = mem.slot_writer.exists(addr) ? mem.slot_writer[addr] : null;
      record.client = client;
      record.seq = rd;
      record.data = mem.read_record(addr);
      sx_tb_log::check("record address", burst != null && burst.issue == rd, $sformatf(
                       "client %0d record %0d: slot 0x%08h last written by burst %0d",
                       client,
                       rd,
                       addr,
                       burst == null ? -1 : burst.issue
                       ));
      if (burst == null) break;
      record.landed_cycle  = burst.landed_cycle;
      record.written_cycle = burst.written_cycle;
      sx_tb_log::check("record in memory", record.data == burst.record(), $sformatf(
                       "client %0d record %0d changed in memory before it was read", client, rd));
      records.push_back(record);
      rd++;
    end
    mem.ring_read(client, rd);
    bus.wr(AddrRingRdptr, 32'(rd));
  endtask

  function void stop();
    running = 1'b0;
  endfunction
endclass
