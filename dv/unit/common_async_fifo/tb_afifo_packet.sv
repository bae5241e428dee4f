// tb_afifo_packet: one packet-mode ebt_async_fifo with its frame writer and scoreboard.
// Function: on each rising start, writes count frames back to back without stalls (1 to
//           MaxBeats beats, one in four longer: MaxBeats+1 to 3*MaxBeats); the reader stalls
//           while rd_stall is high and reads with random ready otherwise. Checks from the frames
//           written and the specification: a frame whose first beat saw wr_drop_pulse never
//           appears; every other frame comes out in order, whole, or (only a frame longer than
//           MaxBeats) cut after at least MaxBeats beats with rd_last and rd_abort on its last
//           beat; drop pulses only on first beats. On check: every frame that found room came
//           out, out + dropped = frames written, and the run produced drops and cuts.
// Latency:  not checked.
// Handshakes: drives wr_valid/wr_data/wr_last at the write clock's falling edge and rd_ready
//           at the read clock's falling edge; samples at the rising edges.
module tb_afifo_packet #(
  parameter int unsigned Width     = 16,
  parameter int unsigned DepthLog2 = 5,
  parameter int unsigned MaxBeats  = 12
) (
  input  logic        wr_clk,
  input  logic        rd_clk,
  input  logic        rst_n,
  input  logic        start,
  input  int unsigned count,
  input  logic        rd_stall,
  input  logic        check,
  output logic        wr_done,
  output int unsigned errors
);

  logic             wr_valid;
  logic             wr_ready;
  logic [Width-1:0] wr_data;
  logic             wr_last;
  logic             wr_drop;
  logic             rd_valid;
  logic             rd_ready;
  logic [Width-1:0] rd_data;
  logic             rd_last;
  logic             rd_abort;

  ebt_async_fifo #(
    .Width        (Width),
    .DepthLog2    (DepthLog2),
    .PacketMode   (1'b1),
    .MaxFrameBeats(MaxBeats)
  ) u_dut (
    .wr_clk       (wr_clk),
    .wr_rst_n     (rst_n),
    .wr_valid     (wr_valid),
    .wr_ready     (wr_ready),
    .wr_data      (wr_data),
    .wr_last      (wr_last),
    .wr_drop_pulse(wr_drop),
    .rd_clk       (rd_clk),
    .rd_rst_n     (rst_n),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd_data      (rd_data),
    .rd_last      (rd_last),
    .rd_abort     (rd_abort)
  );

  // Frames as written: every beat in order, and per frame its first beat, planned length and
  // whether its first beat was dropped.
  logic        [Width-1:0] wr_beats                                             [$];
  int unsigned             fr_start                                             [$];
  int unsigned             fr_plan                                              [$];
  bit                      fr_drop                                              [$];
  int unsigned             wr_plan;  // planned length of the frame being driven
  bit                      mon_in_frame;
  int unsigned             drop_pulses;
  int unsigned             rd_fr;  // frame the reader is in or expects next
  int unsigned             rd_off;  // beats of it read so far
  int unsigned             frames_out;
  int unsigned             cuts;
  int unsigned             frames_driven;

  function automatic logic [Width-1:0] rand_word();
    logic [Width-1:0] w;
    for (int unsigned i = 0; i < Width; i++) begin
      w[i] = 1'($urandom());
    end
    return w;
  endfunction

  initial begin
    wr_valid      = 1'b0;
    wr_data       = '0;
    wr_last       = 1'b0;
    wr_done       = 1'b0;
    wr_plan       = 0;
    rd_ready      = 1'b0;
    mon_in_frame  = 1'b0;
    drop_pulses   = 0;
    rd_fr         = 0;
    rd_off        = 0;
    frames_out    = 0;
    cuts          = 0;
    frames_driven = 0;
    errors        = 0;
  end

  always @(posedge start) begin
    wr_done = 1'b0;
    for (int unsigned f = 0; f < count; f++) begin
      int unsigned beats;
      if (($urandom % 4) == 0) begin
        beats = MaxBeats + 1 + ($urandom % (2 * MaxBeats));
      end else begin
        beats = 1 + ($urandom % MaxBeats);
      end
      for (int unsigned b = 0; b < beats; b++) begin
        @(negedge wr_clk);
        wr_valid = 1'b1;
        wr_data  = rand_word();
        wr_last  = (b == beats - 1);
        wr_plan  = beats;
      end
      @(negedge wr_clk);
      wr_valid = 1'b0;
      frames_driven++;
    end
    wr_done = 1'b1;
  end

  // Write monitor: the drop decision is wr_drop_pulse in the cycle of the first beat.
  always @(posedge wr_clk) begin
    if (wr_drop) begin
      drop_pulses++;
      if (!wr_valid || mon_in_frame) begin
        $display("ERROR packet %0dx%0d: drop pulse not on a first beat", Width, 1 << DepthLog2);
        errors++;
      end
    end
    if (wr_valid) begin
      if (!wr_ready) begin
        $display("ERROR packet %0dx%0d: wr_ready low in packet mode", Width, 1 << DepthLog2);
        errors++;
      end
      if (!mon_in_frame) begin
        fr_start.push_back(wr_beats.size());
        fr_plan.push_back(wr_plan);
        fr_drop.push_back(wr_drop);
      end
      wr_beats.push_back(wr_data);
      mon_in_frame = !wr_last;
    end
  end

  always @(negedge rd_clk) begin
    rd_ready = !rd_stall && (($urandom % 5) != 0);
  end

  // Read scoreboard, beat by beat.
  always @(posedge rd_clk) begin
    if (rd_valid && rd_ready) begin
      if (rd_off == 0) begin
        while ((rd_fr < fr_drop.size()) && fr_drop[rd_fr]) rd_fr++;
      end
      if (rd_fr >= fr_start.size()) begin
        $display("ERROR packet %0dx%0d: beat out of nothing", Width, 1 << DepthLog2);
        errors++;
      end else begin
        if (rd_data !== wr_beats[fr_start[rd_fr]+rd_off]) begin
          $display("ERROR packet %0dx%0d frame %0d beat %0d: got %h expected %h", Width,
                   1 << DepthLog2, rd_fr, rd_off, rd_data, wr_beats[fr_start[rd_fr]+rd_off]);
          errors++;
        end
        rd_off++;
        if (rd_abort && !rd_last) begin
          $display("ERROR packet %0dx%0d frame %0d: abort without last", Width, 1 << DepthLog2,
                   rd_fr);
          errors++;
        end
        if (rd_last && rd_abort) begin
          cuts++;
          if ((fr_plan[rd_fr] <= MaxBeats) || (rd_off < MaxBeats) || (rd_off >= fr_plan[rd_fr]))
          begin
            $display("ERROR packet %0dx%0d frame %0d: cut after %0d of %0d beats", Width,
                     1 << DepthLog2, rd_fr, rd_off, fr_plan[rd_fr]);
            errors++;
          end
        end else if (rd_last && (rd_off != fr_plan[rd_fr])) begin
          $display("ERROR packet %0dx%0d frame %0d: last after %0d of %0d beats", Width,
                   1 << DepthLog2, rd_fr, rd_off, fr_plan[rd_fr]);
          errors++;
        end else if (!rd_last && (rd_off == fr_plan[rd_fr])) begin
          $display("ERROR packet %0dx%0d frame %0d: no last on beat %0d", Width, 1 << DepthLog2,
                   rd_fr, rd_off);
          errors++;
        end
        if (rd_last) begin
          rd_fr++;
          rd_off = 0;
          frames_out++;
        end
      end
    end
  end

  always @(posedge check) begin
    int unsigned dropped;
    dropped = 0;
    foreach (fr_drop[i]) dropped += fr_drop[i] ? 1 : 0;
    while ((rd_fr < fr_drop.size()) && fr_drop[rd_fr]) rd_fr++;
    $display("packet %0dx%0d: %0d frames written, %0d out, %0d dropped, %0d cut", Width,
             1 << DepthLog2, fr_start.size(), frames_out, drop_pulses, cuts);
    if ((fr_start.size() != frames_driven) || (rd_fr != frames_driven) || (rd_off != 0)) begin
      $display("ERROR packet %0dx%0d: %0d frames written, reader at frame %0d beat %0d", Width,
               1 << DepthLog2, fr_start.size(), rd_fr, rd_off);
      errors++;
    end
    if ((dropped != drop_pulses) || (frames_out + drop_pulses != frames_driven)) begin
      $display("ERROR packet %0dx%0d: %0d out + %0d drop pulses (%0d first beats) != %0d", Width,
               1 << DepthLog2, frames_out, drop_pulses, dropped, frames_driven);
      errors++;
    end
    if ((drop_pulses == 0) || (cuts == 0)) begin
      $display("ERROR packet %0dx%0d: the run exercised no drop or no cut", Width, 1 << DepthLog2);
      errors++;
    end
  end

endmodule
