class pv_axi_txn;
  bit         is_write;
  int         port;
  bit [7:0]   id;
  bit [34:0]  addr;
  bit [7:0]   len;
  bit [2:0]   size = 5;
  bit [1:0]   burst = PV_BURST_INCR;
  bit         lock;
  bit [3:0]   qos;
  bit [23:0]  user;
  bit [255:0] wdata[$];
  bit [31:0]  wstrb[$];
  int         w_gaps[$];       // idle cycles before each W beat, when given

  // Bookkeeping
  longint     t_addr = -1;
  longint     t_done = -1;
  int         seq;
  int         beats_seen;
  bit [1:0]   bresp;

  // Beat geometry
  bit [34:0]  beat_addr[$];
  int         beat_lo[$];      // first active byte, line offset
  int         beat_hi[$];      // last active byte, line offset
  int         beat_group[$];   // line request the beat belongs to
  bit [28:0]  group_line[$];
  bit [7:0]   group_demand[$];
  int         group_beats[$];
  bit [7:0]   group_ruser[$];
  int         group_seen[$];
  longint     group_first[$];    // cycle of the line's first R beat, its latest insertion time

  // Read data as it arrived
  bit [255:0] rdata[$];
  bit [1:0]   rresp[$];
  bit [7:0]   ruser_seen[$];

  function int bytes_per_beat();
    return 1 << size;
  endfunction

  function void compute();
    int nbytes = bytes_per_beat();
    bit [34:0] aligned = addr & ~35'(nbytes - 1);
    int container = nbytes * (int'(len) + 1);
    bit [34:0] wrap_lo = addr & ~35'(container - 1);
    beat_addr.delete(); beat_lo.delete(); beat_hi.delete(); beat_group.delete();
    group_line.delete(); group_demand.delete(); group_beats.delete();
    group_ruser.delete(); group_seen.delete(); group_first.delete();

    for (int i = 0; i <= int'(len); i++) begin
      bit [34:0] a;
      bit [34:0] top;
      if (burst == PV_BURST_FIXED) a = addr;
      else if (burst == PV_BURST_WRAP) a = wrap_lo + 35'((addr - wrap_lo + 35'(i * nbytes)) % container);
      else a = (i == 0) ? addr : aligned + 35'(i * nbytes);
      top = (a & ~35'(nbytes - 1)) + 35'(nbytes - 1);
      beat_addr.push_back(a);
      beat_lo.push_back(int'(a[5:0]));
      beat_hi.push_back(int'(top[5:0]));
      if (i == 0 || a[34:6] != beat_addr[i-1][34:6]) begin
        group_line.push_back(a[34:6]);
        group_demand.push_back(0);
        group_beats.push_back(0);
        group_ruser.push_back(0);
        group_seen.push_back(0);
        group_first.push_back(-1);
      end
      beat_group.push_back(group_line.size() - 1);
      group_beats[group_line.size()-1]++;
    end

    // Demand mask of each line request
    foreach (group_line[g]) begin
      if (user[7:0] != 0) group_demand[g] = user[7:0];
      else
        foreach (beat_group[i])
          if (beat_group[i] == g)
            for (int b = beat_lo[i]; b <= beat_hi[i]; b++) group_demand[g][b/8] = 1'b1;
    end
  endfunction

  // Byte enables of one beat after the AWUSER word filter, by line offset
  function bit byte_written(int beat, int lane, output bit [28:0] line, output int offset);
    bit [34:0] a = (beat_addr[beat] & ~35'd31) + 35'(lane);
    line = a[34:6];
    offset = int'(a[5:0]);
    if (!wstrb[beat][lane]) return 0;
    if (offset < beat_lo[beat] || offset > beat_hi[beat]) return 0;
    if (user[7:0] != 0 && !user[offset/8]) return 0;
    return 1;
  endfunction

  function string describe();
    return $sformatf("%s p%0d id %02x addr %09x len %0d size %0d burst %0d user %06x",
                     is_write ? "WR" : "RD", port, id, addr, len, size, burst, user);
  endfunction
endclass
