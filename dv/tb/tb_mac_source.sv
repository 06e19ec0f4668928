// =============================================================================
// tb_mac_source.sv : 10GbE MAC source model on s_axis
// =============================================================================

module tb_mac_source (
  input  logic        clk_i,
  output logic [63:0] tdata_o,
  output logic [7:0]  tkeep_o,
  output logic        tvalid_o,
  output logic        tlast_o,
  output logic        tuser_o
);

  // ===========================================================================
  // Pacing constants
  // ===========================================================================

  // Credit is counted in 1/32 byte: 10 Gb/s at 320 MHz is 3.90625 bytes a cycle.
  localparam int CREDIT_PER_CYCLE = 125;
  localparam int CREDIT_PER_BEAT  = 256;
  localparam int WIRE_OVERHEAD    = 24;  // FCS, preamble and inter-frame gap
  localparam int MODE_LINE        = 0;
  localparam int MODE_FLOOD       = 2;

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int          frame_first[$];
  int          frame_beats[$];
  int          frame_batch[$];
  int          frame_mode[$];
  int          frame_idle[$];
  int          frame_bytes[$];
  logic [63:0] beat_data[$];
  logic [7:0]  beat_keep[$];
  bit          beat_last[$];
  bit          beat_user[$];
  bit          beat_mark[$];

  // Host side
  int          released_batch;
  int          finished_batch;
  int          current_frame;
  int          current_beat;
  longint      cycle;
  longint      mark_cycle[int];
  int          frames_sent;

  int          credit;
  bit          sending;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk_i);
      cycle <= cycle + 1;
    end
  end

  function automatic int keep_bytes(logic [7:0] keep);
    int count;
    count = 0;
    for (int i = 0; i < 8; i++) begin
      count += int'(keep[i]);
    end
    return count;
  endfunction

  task automatic load(input string path);
    int    fd;
    string line;
    string kind;
    int    index;
    int    batch;
    int    mode;
    int    idle;
    int    beats;
    logic [63:0] data;
    logic [7:0]  keep;
    int    last;
    int    user;
    int    mark;
    int    bytes;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while ($fgets(line, fd) > 0) begin
      void'($sscanf(line, "%s", kind));
      if (kind == "F") begin
        void'($sscanf(line, "F %d %d %d %d %d", index, batch, mode, idle, beats));
        frame_first.push_back(beat_data.size());
        frame_beats.push_back(beats);
        frame_batch.push_back(batch);
        frame_mode.push_back(mode);
        frame_idle.push_back(idle);
        frame_bytes.push_back(0);
      end else if (kind == "B") begin
        void'($sscanf(line, "B %h %h %d %d %d", data, keep, last, user, mark));
        beat_data.push_back(data);
        beat_keep.push_back(keep);
        beat_last.push_back(last != 0);
        beat_user.push_back(user != 0);
        beat_mark.push_back(mark != 0);
        bytes = frame_bytes.pop_back();
        frame_bytes.push_back(bytes + keep_bytes(keep));
      end
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Frame loop
  // ===========================================================================

  // Beats change at the falling edge and are taken at the next rising edge.
  task automatic next_cycle();
    @(negedge clk_i);
    credit += CREDIT_PER_CYCLE;
    // an idle line saves no credit for a later burst
    if (!sending && credit > CREDIT_PER_BEAT) begin
      credit = CREDIT_PER_BEAT;
    end
  endtask

  task automatic send_frame(input int f);
    int beat;
    repeat (frame_idle[f]) next_cycle();
    while (credit < CREDIT_PER_BEAT) begin
      next_cycle();
    end
    sending = 1'b1;
    for (int k = 0; k < frame_beats[f]; k++) begin
      if (frame_mode[f] == MODE_LINE) begin
        while (credit < CREDIT_PER_BEAT) begin
          next_cycle();
        end
      end
      // Frame and beat number change together with the beat, so a wait for a
      // beat never ends in the idle time before its frame
      beat          = frame_first[f] + k;
      current_frame = f;
      current_beat  = k;
      tdata_o       = beat_data[beat];
      tkeep_o       = beat_keep[beat];
      tlast_o       = beat_last[beat];
      tuser_o       = beat_user[beat];
      tvalid_o      = 1'b1;
      credit       -= CREDIT_PER_BEAT;
      if (beat_mark[beat]) begin
        mark_cycle[f * 256 + k] = cycle + 1;
      end
      next_cycle();
      tvalid_o = 1'b0;
      tlast_o  = 1'b0;
      tuser_o  = 1'b0;
    end
    sending = 1'b0;
    // A flood frame pays nothing back, so the input runs above line rate on purpose
    if (frame_mode[f] == MODE_FLOOD) begin
      credit = CREDIT_PER_BEAT;
    end else begin
      credit -= (frame_bytes[f] + WIRE_OVERHEAD - 8 * frame_beats[f]) * 32;
    end
    frames_sent++;
  endtask

  // One-beat frames in consecutive cycles from the current falling edge, used
  // only while no frame is being sent
  task automatic probe_beats(input int count);
    for (int k = 0; k < count; k++) begin
      tdata_o  = 64'hB0A7_0000_0000_0000 | 64'(k);
      tkeep_o  = 8'hFF;
      tlast_o  = 1'b1;
      tuser_o  = 1'b0;
      tvalid_o = 1'b1;
      @(negedge clk_i);
    end
    tvalid_o = 1'b0;
    tlast_o  = 1'b0;
  endtask

  initial begin
    released_batch = 0;
    finished_batch = 0;
    current_frame  = -1;
    current_beat   = -1;
    frames_sent    = 0;
    credit         = CREDIT_PER_BEAT;
    sending        = 1'b0;
    tdata_o  = '0;
    tkeep_o  = '0;
    tvalid_o = 1'b0;
    tlast_o  = 1'b0;
    tuser_o  = 1'b0;
    load("frames.txt");
    @(negedge clk_i);
    for (int f = 0; f < frame_beats.size(); f++) begin
      while (released_batch < frame_batch[f]) begin
        next_cycle();
      end
      send_frame(f);
      if (f + 1 == frame_beats.size() || frame_batch[f + 1] != frame_batch[f]) begin
        finished_batch = frame_batch[f];
      end
    end
    current_frame = frame_beats.size();
  end

endmodule
