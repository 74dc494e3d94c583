package mrb_sink_pkg;
  import mrb_pkg::*;
  import mrb_tb_pkg::*;

  class mrb_packet;
    int tid;
    bit [23:0] user;
    bit [511:0] data[$];
    bit [63:0] keep[$];
    longint unsigned done_cycle;

    function bit is_record();
      return user[0];
    endfunction

    function bit error();
      return user[1];
    endfunction

    function int bag();
      return int'(user[21:2]);
    endfunction

    function bit [7:0] byte_at(int index);
      return data[index / 64][8*(index%64)+:8];
    endfunction

    function bit [31:0] word_at(int index);
      bit [31:0] v;
      for (int i = 0; i < 4; i++) v[8*i+:8] = byte_at(index + i);
      return v;
    endfunction

    function bit [15:0] half_at(int index);
      return {byte_at(index + 1), byte_at(index)};
    endfunction
  endclass

  class mrb_stream_sink;
    typedef enum int {
      ReadyAlways,
      ReadyRandom,
      ReadyBursty
    } ready_mode_e;

    ready_mode_e mode = ReadyRandom;
    int ready_pct = 75;
    int burst_max = 64;

    bit tready;
    int phase_left;
    bit phase_on = 1;
    int reset_cycles;
    bit prev_wait;
    stream_req_t prev_req;
    mrb_packet current;
    mrb_packet received[$];
    longint unsigned beats;
    longint unsigned now;

    function void fail(string msg);
      tb_error($sformatf("sink: %s", msg));
    endfunction

    function void drop_all();
      current = null;
      received.delete();
      prev_wait = 0;
      tready = 0;
    endfunction

    function bit next_ready();
      case (mode)
        ReadyAlways: return 1;
        ReadyRandom: return chance(ready_pct);
        default: begin
          if (phase_left <= 0) begin
            phase_on = !phase_on;
            phase_left = urand_range(1, burst_max);
          end
          phase_left--;
          return phase_on;
        end
      endcase
    endfunction

    function bit tick(stream_req_t req, bit rst_n);
      now++;
      if (!rst_n) begin
        if (req.tvalid === 1'b1 && reset_cycles >= 0 && !power_up) fail("TVALID high during reset");
        drop_all();
        reset_cycles = req.tvalid === 1'b1 ? -1 : 0;
        return 0;
      end
      if (reset_cycles < 0) reset_cycles = 0;
      reset_cycles++;
      if (reset_cycles <= 2 && req.tvalid === 1'b1) fail("TVALID high within two cycles of reset release");
      if ($isunknown(req.tvalid)) fail("TVALID unknown");

      if (prev_wait) begin
        if (req.tvalid !== 1'b1) fail("TVALID dropped before TREADY");
        else if (req !== prev_req) fail("stream payload changed before TREADY");
      end

      if (req.tvalid && tready) begin
        bit [23:0] user = 24'(req.tuser);
        beats++;
        if ($isunknown(req.tdata) || $isunknown(req.tkeep) || $isunknown(req.tuser) || $isunknown(req.tid))
          fail("unknown bits on an accepted beat");
        if (current == null) begin
          current = new();
          current.tid = int'(req.tid);
          current.user = user;
        end else if (current.tid != int'(req.tid) || current.user != user) begin
          fail($sformatf("packet of queue %0d user 0x%0h interleaved with queue %0d user 0x%0h",
                         current.tid, current.user, req.tid, user));
        end
        current.data.push_back(req.tdata);
        current.keep.push_back(req.tkeep);
        if (!req.tlast && req.tkeep != '1) fail("TKEEP not all ones before the last beat");
        if (req.tlast) begin
          current.done_cycle = cycle;
          received.push_back(current);
          current = null;
        end
      end
      prev_wait = req.tvalid && !tready;
      prev_req = req;
      tready = next_ready();
      return tready;
    endfunction
  endclass

endpackage
