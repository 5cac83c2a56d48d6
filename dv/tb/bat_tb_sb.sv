// Scoreboard: every client frame leaves once and in order per LLID, or is counted.
package bat_tb_sb_pkg;
  import bat_tb_pkg::*;

  localparam int KEY_BCAST = 256;
  localparam int KEYS = 257;

  typedef struct {
    int     id;
    bit     err;  // expected to end with an error block
    longint cycle;
    int     mib_index;  // its frame event in the per-link model, or -1
    int     mib_epoch;
  } ds_entry_t;

  typedef struct {
    bit     marked;    // expected with TUSER error
    longint bd_cycle;  // its burst at the OLT
    longint end_cycle;
    longint last_cycle;  // a 1G frame's last code-group at the OLT, 0 when not known
  } us_entry_t;

  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int US_SETTLE = 200;  // cycles from a burst's end to the last event of its frames

  // PER-LINK MODEL
  // Each event that a link's counters must count, with the first and last
  // cycle in which the design may count it. A read or snapshot is checked
  // against the events that certainly and possibly fall between two zeroings
  // of the counter, so no check depends on the design's own timing.
  typedef struct {
    int     counter;  // octet counts use the LO index
    longint amount;
    longint earliest;
    longint latest;
  } mib_event_t;

  class mib_model_c;
    bit         enabled;
    int         epoch;  // advances with every reset, so late updates of older events are ignored
    mib_event_t events[256][$];
    bit         registered[256];  // REGISTERED at the OLT, for downstream frames
    longint     dereg_cycle[256];  // deregistered by the host from this cycle
    bit         discard_next;  // the next client frame falls under the reset discard
    bit         fake_mpcp[int];  // client frames carrying EtherType 0x8808 and an unknown opcode

    function new();
      foreach (dereg_cycle[i]) dereg_cycle[i] = NEVER;
    endfunction

    function int add(int link, int counter, longint amount, longint earliest, longint latest);
      mib_event_t entry;
      if (!enabled || link < 0 || link > 255) return -1;
      entry.counter = counter;
      entry.amount = amount;
      entry.earliest = earliest;
      entry.latest = latest;
      events[link].push_back(entry);
      return events[link].size() - 1;
    endfunction

    function void settle(int link, int index, int from_epoch, longint earliest, longint latest);
      if (!enabled || index < 0 || from_epoch != epoch || link < 0 || link > 255) return;
      if (index >= events[link].size()) return;
      events[link][index].earliest = earliest;
      events[link][index].latest = latest;
    endfunction

    // Every count from before a datapath reset is gone
    function void clear();
      foreach (events[i]) events[i].delete();
      epoch++;
      discard_next = 1'b0;
    endfunction

    // Sum of the events counted after a zeroing in [from_lo, from_hi] and no
    // later than one in [to_lo, to_hi]. Low holds the certain ones and high
    // the possible ones.
    function void range(int link, int counter, longint from_lo, longint from_hi, longint to_lo, longint to_hi,
                        output longint low, output longint high);
      low = 0;
      high = 0;
      for (int i = 0; i < events[link].size(); i++) begin
        if (events[link][i].counter != counter) continue;
        if (events[link][i].earliest > from_hi && events[link][i].latest <= to_lo) low += events[link][i].amount;
        if (events[link][i].latest > from_lo && events[link][i].earliest <= to_hi) high += events[link][i].amount;
      end
    endfunction

    function longint total(int link, int counter);
      longint sum = 0;
      for (int i = 0; i < events[link].size(); i++)
        if (events[link][i].counter == counter) sum += events[link][i].amount;
      return sum;
    endfunction

    function bit used(int link);
      return events[link].size() > 0;
    endfunction

    // DOWNSTREAM

    // A client frame's first beat, returning the index of its frame event
    function int ds_first_beat(int link, bit bcast, int len, bit err, int underrun, longint cycle);
      int beats, bytes, index;
      if (!enabled || bcast) return -1;
      if (discard_next) begin
        discard_next = 1'b0;
        void'(add(link, LINK_DS_RESET_DISCARD, 1, cycle, cycle + 4));
        return -1;
      end
      if (!registered[link]) begin
        void'(add(link, LINK_DS_UNREG_DROP, 1, cycle, cycle + 4));
        return -1;
      end
      // A frame ended with an error block counts its whole beats before that block
      beats = (len + 15) / 16;
      if (underrun > 0 && underrun < beats && underrun <= 124) bytes = 16 * underrun;
      else if (len + 4 > 2000) bytes = 1984;
      else if (err) bytes = 16 * (beats - 1);
      else bytes = (len < 60 ? 60 : len) + 4;
      index = add(link, LINK_DS_FRAMES, 1, cycle, NEVER);
      void'(add(link, LINK_DS_OCTETS_LO, bytes, cycle, NEVER));
      return index;
    endfunction

    // Its last beat, which dates the ingress error events
    function void ds_last_beat(int link, int len, bit err, int underrun, longint first, longint last, int index,
                               int from_epoch);
      int beats = (len + 15) / 16;
      if (!enabled || index < 0 || from_epoch != epoch) return;
      if (underrun > 0 && underrun < beats && underrun <= 124) void'(add(link, LINK_DS_UNDERRUN, 1, first, last + 4));
      else if (len + 4 > 2000) void'(add(link, LINK_DS_OVERSIZE, 1, first, last + 4));
      else if (err) void'(add(link, LINK_DS_CLIENT_ERR, 1, first, last + 4));
    endfunction

    // The frame was seen on the line, which dates its count
    function void ds_on_line(int link, int index, int from_epoch, longint counted);
      settle(link, index, from_epoch, counted - 3, counted + 3);
      settle(link, index + 1, from_epoch, counted - 3, counted + 3);
    endfunction

    // UPSTREAM

    function void us_event(int link, int counter, us_entry_t burst);
      void'(add(link, counter, 1, burst.bd_cycle, burst.end_cycle + US_SETTLE));
    endfunction

    // A frame taken by the client in this cycle
    function void us_delivered(int link, int len, bit err, longint cycle);
      void'(add(link, LINK_US_FRAMES, 1, cycle - 3, cycle + 3));
      void'(add(link, LINK_US_OCTETS_LO, len + 4, cycle - 3, cycle + 3));
      if (err) void'(add(link, LINK_US_FEC_MARKED, 1, cycle - 3, cycle + 3));
    endfunction
  endclass

  mib_model_c mib;

  // A unicast burst that answers a window, with what its frames will count
  class us_burst_c;
    int        llid;
    us_entry_t timing;
    longint    window_end;
    bit        cut;
    int        counters[$];  // events of its frames and MPCP frames
    int        frame_ids[$];  // frames for the client
    bit        frame_marked[$];
  endclass

  class scoreboard_c;
    ds_entry_t ds_queue[KEYS][$];
    int        us_queue[256][$];
    us_entry_t us_info[256][$];  // beside us_queue

    int        ds_expected;
    int        ds_matched;
    int        ds_errored;
    int        ds_failures;
    int        ds_pad_nonzero;
    int        ds_cut;
    bit        ds_cut_allowed;  // a datapath reset may leave a damaged frame on the line
    int        us_sent;
    int        us_matched;
    int        us_skipped;
    int        us_marked;
    int        us_failures;
    int        max_failures = 10;
    bit        marked_checked;  // TUSER error checked without the per-link model
    longint    us_delay_max;  // client's last beat less a 1G frame's last code-group, cycles

    function void fail(string text);
      if (ds_failures + us_failures <= max_failures) $error("scoreboard: %s", text);
    endfunction

    // DOWNSTREAM

    function void ds_expect(int key, int id, bit err, longint cycle, int mib_index = -1, int mib_epoch = 0);
      ds_entry_t entry;
      entry.id = id;
      entry.err = err;
      entry.cycle = cycle;
      entry.mib_index = mib_index;
      entry.mib_epoch = mib_epoch;
      ds_queue[key].push_back(entry);
      ds_expected++;
    endfunction

    // A client frame decoded from the line, the model holding its bytes
    function void ds_line(int llid, int flags, int len, longint counted = 0);
      int key;
      ds_entry_t head;
      // The error block of a one-beat frame with TUSER error can replace the
      // end of its preamble. Frames leave in the order they were taken, so
      // such a frame is the oldest one expected.
      if (flags[DF_ERROR] && (!flags[DF_PREAMBLE] || !flags[DF_CRC8]) && !ds_cut_allowed) begin
        key = oldest_key();
        if (key >= 0 && ds_queue[key][0].err) begin
          head = ds_queue[key].pop_front();
          if (key < 256) mib.ds_on_line(key, head.mib_index, head.mib_epoch, counted);
          ds_errored++;
          return;
        end
      end
      key = llid == LLID_BCAST ? KEY_BCAST : llid;
      if (key > 255 && key != KEY_BCAST) begin
        ds_failures++;
        fail($sformatf("downstream frame with LLID 0x%04h", llid));
        return;
      end
      if (!flags[DF_PREAMBLE] || !flags[DF_CRC8]) begin
        ds_failures++;
        fail($sformatf("downstream frame for LLID 0x%04h: preamble or CRC-8 wrong", llid));
      end
      if (ds_cut_allowed && (flags[DF_ERROR] || !flags[DF_FCS])) begin
        ds_cut++;
        return;
      end
      if (ds_queue[key].size() == 0) begin
        ds_failures++;
        fail($sformatf("downstream frame for LLID 0x%04h (%0d bytes) was never sent", llid, len));
        return;
      end
      head = ds_queue[key].pop_front();
      if (key < 256) mib.ds_on_line(key, head.mib_index, head.mib_epoch, counted);
      if (head.err) begin
        if (!flags[DF_ERROR]) begin
          ds_failures++;
          fail($sformatf("frame %0d for LLID 0x%04h should end with an error block", head.id, llid));
        end
        ds_errored++;
        return;
      end
      if (flags[DF_ERROR] || !flags[DF_FCS] || !bm_dpi_ds_match(head.id, 0)) begin
        ds_failures++;
        fail($sformatf("frame %0d for LLID 0x%04h differs on the line (got frame %0d, %0d bytes, flags 0x%02h)",
                       head.id, llid, bm_dpi_ds_id(), len, flags));
        return;
      end
      if (!bm_dpi_ds_match(head.id, 1)) ds_pad_nonzero++;
      ds_matched++;
    endfunction

    function int oldest_key();
      int oldest = -1;
      for (int key = 0; key < KEYS; key++)
        if (ds_queue[key].size() > 0 && (oldest < 0 || ds_queue[key][0].cycle < ds_queue[oldest][0].cycle))
          oldest = key;
      return oldest;
    endfunction

    function int ds_outstanding();
      int total = 0;
      for (int key = 0; key < KEYS; key++) total += ds_queue[key].size();
      return total;
    endfunction

    // Forgets frames that a reset may have cut
    function void ds_flush();
      for (int key = 0; key < KEYS; key++) ds_queue[key].delete();
    endfunction

    // UPSTREAM

    function void us_expect(int link, int id, us_entry_t info = '{0, 0, NEVER, 0});
      us_queue[link].push_back(id);
      us_info[link].push_back(info);
      us_sent++;
    endfunction

    // A frame delivered on the client port, its bytes held by the model. Frames
    // passed over were dropped under backpressure.
    function void us_client(int link, bit err, longint cycle = 0);
      us_entry_t info;
      int position = -1;
      for (int i = 0; i < us_queue[link].size() && position < 0; i++)
        if (bm_dpi_rx_match(us_queue[link][i])) position = i;
      if (position < 0) begin
        us_failures++;
        fail($sformatf("upstream frame on link %0d (%0d bytes, id %0d) matches no frame sent", link,
                       bm_dpi_rx_len(), bm_dpi_rx_id()));
        return;
      end
      us_skipped += position;
      for (int i = 0; i <= position; i++) begin
        void'(us_queue[link].pop_front());
        info = us_info[link].pop_front();
        if (i < position) mib.us_event(link, LINK_US_OVERFLOW_DROP, info);
      end
      if (err) us_marked++;
      us_matched++;
      if (info.last_cycle > 0 && cycle - info.last_cycle > us_delay_max) us_delay_max = cycle - info.last_cycle;
      if (marked_checked && !mib.enabled && err != info.marked) begin
        us_failures++;
        fail($sformatf("upstream frame on link %0d delivered with TUSER error %0b, expected %0b", link, err,
                       info.marked));
      end
      if (mib.enabled) begin
        mib.us_delivered(link, bm_dpi_rx_len(), err, cycle);
        if (err != info.marked) begin
          us_failures++;
          fail($sformatf("upstream frame on link %0d delivered with TUSER error %0b, expected %0b", link, err,
                         info.marked));
        end
      end
    endfunction

    function int us_outstanding();
      int total = 0;
      for (int link = 0; link < 256; link++) total += us_queue[link].size();
      return total;
    endfunction

    // Frames still queued are dropped ones once the line is quiet
    function int us_settle();
      int total = us_outstanding();
      us_skipped += total;
      for (int link = 0; link < 256; link++) begin
        for (int i = 0; i < us_info[link].size(); i++) mib.us_event(link, LINK_US_OVERFLOW_DROP, us_info[link][i]);
        us_queue[link].delete();
        us_info[link].delete();
      end
      return total;
    endfunction
  endclass

  scoreboard_c sb;

endpackage
