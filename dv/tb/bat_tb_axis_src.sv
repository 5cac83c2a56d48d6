// Downstream client: frames from the model's store, gaps only between frames.
module bat_tb_axis_src
  import bat_tb_pkg::*;
  import bat_tb_sb_pkg::*;
(
    input  logic         i_clk,
    input  longint       i_cycle,
    output logic [127:0] o_tdata,
    output logic [ 15:0] o_tkeep,
    output logic         o_tlast,
    output logic [  9:0] o_tuser,
    output logic         o_tvalid,
    input  logic         i_tready
);

  typedef struct {
    int id;
    int link;
    bit bcast;
    bit err;       // TUSER error on the last beat
    int underrun;  // beat before which TVALID falls, -1 for none
    bit expected;  // the scoreboard expects it on the line
  } frame_t;

  frame_t queue[$];
  rng_c   rng = new(64'h5EED_0001);  // bat_tb reseeds it at time zero
  int     gap_max = 0;
  int     gap_permille = 0;  // chance of a gap before a frame
  int     accepted;
  longint bytes_accepted;
  bit     busy;
  bit     in_frame;  // first beat taken, last beat not yet
  bit     paused;

  initial begin
    o_tvalid = 1'b0;
    o_tdata = '0;
    o_tkeep = '0;
    o_tlast = 1'b0;
    o_tuser = '0;
  end

  function void seed(longint unsigned value);
    rng = new(value);
  endfunction

  function void send(int id, int link, bit bcast, bit err = 1'b0, int underrun = -1, bit expected = 1'b1);
    frame_t frame;
    frame.id = id;
    frame.link = link;
    frame.bcast = bcast;
    frame.err = err;
    frame.underrun = underrun;
    frame.expected = expected;
    queue.push_back(frame);
  endfunction

  function bit idle();
    return queue.size() == 0 && !busy;
  endfunction

  task automatic drive_frame(frame_t frame);
    int beats, len, mib_index, mib_epoch;
    longint first_cycle;
    bit [127:0] data;
    bit [15:0] keep;
    bit last;
    len = bm_dpi_frame_len(frame.id);
    beats = (len + 15) / 16;
    for (int beat = 0; beat < beats; beat++) begin
      if (beat == frame.underrun) begin
        o_tvalid <= 1'b0;
        @(posedge i_clk);
      end
      bm_dpi_frame_beat(frame.id, beat, data, keep, last);
      o_tdata  <= data;
      o_tkeep  <= keep;
      o_tlast  <= last;
      o_tuser  <= {last && frame.err, frame.bcast, frame.link[7:0]};
      o_tvalid <= 1'b1;
      do @(posedge i_clk); while (!i_tready);
      in_frame = !last;
      if (beat == 0) begin
        accepted++;
        first_cycle = i_cycle;
        mib_epoch = mib.epoch;
        mib_index = mib.ds_first_beat(frame.link, frame.bcast, len, frame.err, frame.underrun, i_cycle);
        if (frame.expected)
          sb.ds_expect(frame.bcast ? KEY_BCAST : frame.link, frame.id,
                       frame.err || frame.underrun >= 0 || len + 4 > 2000, i_cycle, mib_index, mib_epoch);
      end
      if (last)
        mib.ds_last_beat(frame.link, len, frame.err, frame.underrun, first_cycle, i_cycle, mib_index, mib_epoch);
      bytes_accepted += $countones(keep);
    end
  endtask

  // Nonblocking writes that different statements make to one variable in one
  // time step are committed in source order under Verilator, not in the order
  // they ran. The outputs therefore drop only where no beat is driven in the
  // same step.
  task automatic drive_idle();
    o_tvalid <= 1'b0;
    o_tlast  <= 1'b0;
  endtask

  initial begin
    frame_t frame;
    forever begin
      @(posedge i_clk);
      if (queue.size() == 0 || paused) continue;
      busy = 1'b1;
      while (queue.size() > 0 && !paused) begin
        frame = queue.pop_front();
        if (gap_max > 0 && rng.chance(gap_permille)) begin
          drive_idle();
          repeat (rng.range(1, gap_max)) @(posedge i_clk);
        end
        drive_frame(frame);
      end
      drive_idle();
      busy = 1'b0;
    end
  end

endmodule
