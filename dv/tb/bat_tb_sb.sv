// Scoreboard: every client frame leaves once and in order per LLID, or is counted.
package bat_tb_sb_pkg;
  import bat_tb_pkg::*;

  localparam int KEY_BCAST = 256;
  localparam int KEYS = 257;

  typedef struct {
    int     id;
    bit     err;  // expected to end with an error block
    longint cycle;
  } ds_entry_t;

  class scoreboard_c;
    ds_entry_t ds_queue[KEYS][$];
    int        us_queue[256][$];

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

    function void fail(string text);
      if (ds_failures + us_failures <= max_failures) $error("scoreboard: %s", text);
    endfunction

    // DOWNSTREAM

    function void ds_expect(int key, int id, bit err, longint cycle);
      ds_entry_t entry;
      entry.id = id;
      entry.err = err;
      entry.cycle = cycle;
      ds_queue[key].push_back(entry);
      ds_expected++;
    endfunction

    // A client frame decoded from the line, the model holding its bytes
    function void ds_line(int llid, int flags, int len);
      int key;
      ds_entry_t head;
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

    function void us_expect(int link, int id);
      us_queue[link].push_back(id);
      us_sent++;
    endfunction

    // A frame delivered on the client port, its bytes held by the model
    function void us_client(int link, bit err);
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
      for (int i = 0; i <= position; i++) void'(us_queue[link].pop_front());
      if (err) us_marked++;
      us_matched++;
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
      for (int link = 0; link < 256; link++) us_queue[link].delete();
      return total;
    endfunction
  endclass

  scoreboard_c sb;

endpackage
