package cbm_sys_tx_pkg;

  import cbm_tx_format_pkg::*;
  import cbm_tx_model_pkg::*;

  // master carrier whose epochs can carry a failing CRC or a wrong index. The
  // base class calls its sample chain without virtual dispatch, so the chain is
  // repeated here to reach the hooks, and the epoch numbering with it.
  class cbm_sys_carrier extends cbm_tx_carrier;
    bit crc_bad[longint];
    int unsigned index_override[longint];
    // local time ns per model ns, which sets the epochs in a timecode second
    real time_scale = 1.0;

    // a cast to an integer rounds already, so nothing is added before it
    function longint unsigned epochs_per_second();
      return longint'(1.0e9 / (period_ns() * time_scale));
    endfunction

    function tx_epoch_t epoch_info(longint epoch);
      tx_epoch_t info;
      longint unsigned absolute;
      longint unsigned per_second;
      timecode_fields_t fields;
      per_second = epochs_per_second();
      absolute = longint'(start_n) + epoch;
      info.epoch = epoch;
      info.seconds = start_seconds + absolute / per_second;
      info.n = int'(absolute % per_second);
      fields.seconds = info.seconds;
      fields.n = info.n;
      fields.ref_id = ref_id;
      fields.leap = leap;
      fields.master_valid = master_valid;
      info.timecode = pack_timecode(fields);
      info.crc = crc16_bits(info.timecode);
      info.master_ns = real'(info.n) * period_ns();
      info.tb_ns = on_time_tb_ns(epoch);
      info.inverted = longint'(epoch) * epoch_len >= flip_symbol;
      return info;
    endfunction

    function int symbol_value(longint k);
      longint epoch;
      int unsigned slot;
      int value;
      if (k < first_symbol) return 0;
      slot = k & (RingSize - 1);
      if (ring_tag[slot] == k) return ring_value[slot];
      epoch = floor_div(k, epoch_len);
      if (epoch != bits_epoch) begin
        tx_epoch_t info;
        logic [TimecodeW-1:0] timecode;
        info = epoch_info(epoch);
        timecode = info.timecode;
        if (index_override.exists(epoch)) timecode[47:38] = index_override[epoch][9:0];
        epoch_bits(timecode, epoch_len, bits);
        if (crc_bad.exists(epoch)) bits[CrcStart+15] = !bits[CrcStart+15];
        bits_epoch = epoch;
      end
      value = bits[k-epoch*epoch_len] ? -1 : 1;
      if (k >= flip_symbol) value = -value;
      ring_tag[slot]   = k;
      ring_value[slot] = value;
      return value;
    endfunction

    function real baseband(real u);
      longint first;
      longint last;
      real sum;
      first = longint'($ceil(u - real'(span)));
      last  = longint'($floor(u + real'(span)));
      sum   = 0.0;
      for (longint k = first; k <= last; k++) begin
        int  value;
        real position;
        int  index;
        real weight;
        value = symbol_value(k);
        if (value == 0) continue;
        position = (u - real'(k) + real'(span)) * PulseSteps;
        index = int'($floor(position));
        weight = position - real'(index);
        sum += value * (pulse[index] + weight * (pulse[index+1] - pulse[index]));
      end
      return sum;
    endfunction

    function real path(real tb_ns);
      real u;
      real cycles;
      u = master_rel_ns(tb_ns) / symbol_ns;
      cycles = carrier_hz * tb_ns * 1.0e-9;
      cycles = cycles - $floor(cycles);
      return baseband(u) * $cos(2.0 * Pi * cycles + carrier_phase);
    endfunction

    function real sample (longint n);
      real tb_ns;
      real value;
      if (amplitude == 0.0) return 0.0;
      if (!prepared) prepare();
      tb_ns = real'(n) * SamplePeriodNs;
      value = path(tb_ns);
      if (echo_gain != 0.0) value += echo_gain * path(tb_ns - echo_delay_ns);
      return amplitude * value;
    endfunction

    // master time in ns since its epoch 0 began, at a testbench time, before the cable
    function real master_now_ns(real tb_ns);
      return tb_ns * (1.0 + rate_ppm * 1.0e-6) + master_offset_ns;
    endfunction
  endclass

endpackage
