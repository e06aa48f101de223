class pv_phy_model;
  int rd_delay;          // controller cycles added to the device read latency
  int wr_delay;          // controller cycles between dfi_wrdata and the device pins
  int init_cycles = 12;

  bit [71:0] rd_beat[longint];      // beat position on dfi_rddata
  int drop_count, delay_count, add_count;
  int dropped, delayed, added;
  int drop_burst_after = -1;        // read bursts let through before one loses its first beat

  // Faults aimed at one beat of one RD, counted from reset
  typedef struct {
    bit [28:0] line;
    int        word;
    int        skip;                  // RDs of the line that carry the word and pass untouched first
    bit [71:0] flips;
  } pv_flip_rule;
  int          rd_seen;
  int          rd_beat_next;          // beat of the current RD
  bit          drop_at[longint];      // 8 * RD index + beat
  bit [71:0]   flip_at[longint];
  pv_flip_rule flip_rules[$];
  int          flipped;

  bit [7:0]   wr_en_pipe[$];
  bit [575:0] wr_data_pipe[$];
  int init_seen;

  function void reset();
    rd_beat.delete();
    wr_en_pipe.delete();
    wr_data_pipe.delete();
    drop_count = 0; delay_count = 0; add_count = 0;
    drop_burst_after = -1;
    init_seen = 0;
    rd_seen = 0;
    rd_beat_next = 0;
    drop_at.delete();
    flip_at.delete();
    flip_rules.delete();
    flipped = 0;
  endfunction

  // FAULTS
  function void drop_beats(int count);  drop_count += count;  endfunction
  function void delay_beats(int count); delay_count += count; endfunction
  function void add_beats(int count);   add_count += count;   endfunction

  // Drops one beat of a later RD, after the given number of other RDs
  function void drop_beat(int after, int beat);
    drop_at[8 * longint'(rd_seen + after) + beat] = 1'b1;
  endfunction

  function void flip_word(bit [28:0] line, int word, int skip, bit [71:0] flips);
    flip_rules.push_back('{line, word, skip, flips});
  endfunction

  // An unexpected beat at a DFI position of its own, where no RD expects one
  function void extra_beat(longint pos, bit [71:0] beat);
    added++;
    phy_error_pos.push_back(pos);
    rd_beat[pos] = beat;
  endfunction

  function void burst_begin(bit [28:0] line = 0, bit [7:0] mask = 0);
    if (drop_burst_after == 0) drop_count++;
    if (drop_burst_after >= 0) drop_burst_after--;
    for (int i = 0; i < flip_rules.size(); i++)
      if (flip_rules[i].line == line && mask[flip_rules[i].word]) begin
        if (flip_rules[i].skip > 0) flip_rules[i].skip--;
        else begin
          int beat = popcount8(mask & ((8'd1 << flip_rules[i].word) - 8'd1));
          flip_at[8 * longint'(rd_seen) + beat] = flip_rules[i].flips;
          flip_rules.delete(i);
          i--;
        end
      end
    rd_seen++;
    rd_beat_next = 0;
  endfunction

  // A beat leaves the device at position pos of device time and reaches dfi_rddata rd_delay cycles later.
  function void device_beat(longint pos, bit [71:0] beat);
    longint at = pos + 8 * rd_delay;
    longint index = 8 * longint'(rd_seen - 1) + rd_beat_next;
    rd_beat_next++;
    if (flip_at.exists(index)) begin
      beat ^= flip_at[index];
      flip_at.delete(index);
      flipped++;
    end
    if (drop_at.exists(index)) begin
      drop_at.delete(index);
      dropped++;
      phy_error_pos.push_back(at);
      return;
    end
    if (drop_count > 0) begin
      drop_count--;
      dropped++;
      phy_error_pos.push_back(at);
      return;
    end
    if (delay_count > 0) begin
      delay_count--;
      delayed++;
      phy_error_pos.push_back(at);
      at += 8;
    end
    if (add_count > 0) begin
      add_count--;
      added++;
      phy_error_pos.push_back(at + 128);
      rd_beat[at + 128] = beat;
    end
    rd_beat[at] = beat;
  endfunction

  function void read_cycle(longint cycle, output bit [575:0] data, output bit [7:0] valid);
    data = 0;
    valid = 0;
    for (int lane = 0; lane < 8; lane++) begin
      longint pos = 8 * cycle + lane;
      if (rd_beat.exists(pos)) begin
        data[72*lane+:72] = rd_beat[pos];
        valid[lane] = 1'b1;
        rd_beat.delete(pos);
      end
    end
  endfunction

  function bit read_pending();
    return rd_beat.size() != 0;
  endfunction

  // Write beats go through a plain delay line
  function void write_cycle(bit [7:0] en, bit [575:0] data, output bit [7:0] dev_en, output bit [575:0] dev_data);
    wr_en_pipe.push_back(en);
    wr_data_pipe.push_back(data);
    if (wr_en_pipe.size() > wr_delay) begin
      dev_en = wr_en_pipe.pop_front();
      dev_data = wr_data_pipe.pop_front();
    end else begin
      dev_en = 0;
      dev_data = 0;
    end
  endfunction

  function bit init_complete(bit init_start);
    if (init_start && init_seen < init_cycles) init_seen++;
    else if (!init_start && init_seen < init_cycles) init_seen = 0;
    return init_seen >= init_cycles;
  endfunction
endclass
