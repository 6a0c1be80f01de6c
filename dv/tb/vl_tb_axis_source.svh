// ============================================================================
// vl_tb_axis_source.svh : AXI4-Stream sample source with gaps and clusters
// ============================================================================

class vl_axis_source;
  virtual vl_axis_if vif;
  vl_rng             rng;

  shortint           stream_i[];
  shortint           stream_q[];
  int                position;

  // After each sample a gap of 1 to gap_max cycles starts with probability
  // gap_per_mille, and paused holds tvalid low
  int                gap_per_mille = 0;
  int                gap_max = 1;
  bit                paused = 1'b0;
  int                gap_left;

  // Every cluster_period samples, cluster_peaks samples of magnitude
  // cluster_level spaced cluster_spacing apart replace the stream
  bit                cluster_mode = 1'b0;
  int                cluster_period = 1500;
  int                cluster_peaks = 9;
  int                cluster_spacing = 7;
  int                cluster_level = 24000;
  int                cluster_index;
  int                cluster_first_edge[$];
  int                cluster_last_edge[$];

  int                accepted;

  // a stream of fresh symbols replaces the looped samples when attached
  vl_stream          stream;

  function new(virtual vl_axis_if vif, vl_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void load(ref shortint i[], ref shortint q[]);
    stream_i = i;
    stream_q = q;
    position = 0;
  endfunction

  function void attach(vl_stream fresh, int block);
    stream = fresh;
    stream.block = block;
    stream_i.delete();
    stream_q.delete();
    position = 0;
  endfunction

  function void set_gaps(int per_mille, int longest);
    gap_per_mille = per_mille;
    gap_max = (longest < 1) ? 1 : longest;
  endfunction

  function void start_clusters();
    cluster_mode = 1'b1;
    cluster_index = 0;
  endfunction

  // Next sample, and whether it is the first or last peak of a cluster
  function bit [31:0] next_sample(output bit first_peak, output bit last_peak);
    shortint i;
    shortint q;
    int phase;
    first_peak = 1'b0;
    last_peak = 1'b0;
    if (stream != null) begin
      bit [31:0] word = stream.sample(position);
      i = shortint'(word[15:0]);
      q = shortint'(word[31:16]);
    end else if (stream_i.size() == 0) return '0;
    else begin
      i = stream_i[position%stream_i.size()];
      q = stream_q[position%stream_i.size()];
    end
    if (cluster_mode) begin
      phase = cluster_index % cluster_period;
      if (phase < cluster_peaks * cluster_spacing && phase % cluster_spacing == 0) begin
        real angle = 2.0 * PI * rng.uniform();
        i = saturate16(round_real(real'(cluster_level) * $cos(angle)));
        q = saturate16(round_real(real'(cluster_level) * $sin(angle)));
        first_peak = (phase == 0);
        last_peak = (phase == (cluster_peaks - 1) * cluster_spacing);
      end
    end
    return {q, i};
  endfunction

  task run();
    bit first_peak;
    bit last_peak;
    bit pending_first;
    bit pending_last;
    forever begin
      @(posedge vif.clk or negedge vif.rst_n);

      // AXI4-Stream requires tvalid low in reset
      if (!vif.rst_n) begin
        vif.drive_tvalid(1'b0);
        gap_left = 0;
        continue;
      end

      if (vif.tvalid && vif.tready) begin
        accepted++;
        position++;
        if (cluster_mode) cluster_index++;
        if (pending_first) cluster_first_edge.push_back(vif.edge_num);
        if (pending_last) cluster_last_edge.push_back(vif.edge_num);
        pending_first = 1'b0;
        pending_last = 1'b0;
      end

      // a held sample stays on the bus until it is taken
      if (vif.tvalid && !vif.tready) continue;

      if (paused || gap_left > 0) begin
        if (gap_left > 0) gap_left--;
        vif.drive_tvalid(1'b0);
      end else if (vif.tvalid && rng.chance(gap_per_mille)) begin
        gap_left = rng.range(1, gap_max) - 1;
        vif.drive_tvalid(1'b0);
      end else begin
        vif.drive_tvalid(1'b1);
        vif.drive_tdata(next_sample(first_peak, last_peak));
        pending_first = first_peak;
        pending_last = last_peak;
      end
    end
  endtask
endclass
