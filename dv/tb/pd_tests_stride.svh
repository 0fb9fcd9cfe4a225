// lines of host h at an 8 MB pool stride, which is 4 MB in channel address
// space: on one channel they share channel line bits [15:0]
function void stride_lines(int h, ref bit [51:0] lines[$]);
  bit [37:0] low = 38'(rng.below(1 << 17)) << 6;
  lines.delete();
  for (int hb = 0; hb < 2048; hb++)
  if (env.ref_model.fwd_valid[h][hb])
    for (int k = 0; k < 16; k++) begin
      bit [37:0] dpa = (38'(hb) << 27) | (38'(k) << 23) | low;
      lines.push_back(env.ref_model.hpa_of(h, 0, dpa));
    end
endfunction

// lines and read latencies of hosts 1 to 3, then lines of every host on each channel and of host 0
task others_behind(int n, output real tput, output int p50, output int p99, output real chan_tput[CHANS+1]);
  longint d[5];
  longint tot;
  longint chan_start[CHANS] = env.lines_by_chan;
  int all[$];
  for (int h = 1; h < HOSTS; h++) begin
    env.host[h].lat.delete();
    env.host[h].keep_lat = 1;
  end
  count_lines(n, d, tot);
  tput = real'(d[1] + d[2] + d[3]) / real'(n);
  for (int c = 0; c < CHANS; c++) chan_tput[c] = real'(env.lines_by_chan[c] - chan_start[c]) / real'(n);
  chan_tput[CHANS] = real'(d[0]) / real'(n);
  for (int h = 1; h < HOSTS; h++) begin
    env.host[h].keep_lat = 0;
    foreach (env.host[h].lat[i]) all.push_back(env.host[h].lat[i]);
  end
  p50 = percentile(all, 50);
  p99 = percentile(all, 99);
endtask

// window long enough to average out the mix of reads and writes per channel
localparam int STRIDE_WINDOW = 30000;

// Host 0 streams reads and writes over the given lines. The other hosts'
// request buffers take about 13,000 cycles to fill with requests for the
// busier channel, so the window starts after 20,000.
task stream_host0(bit [51:0] lines[$], output real tput, output int p50, output int p99, output longint done,
                  output real chan_tput[CHANS+1]);
  longint done0;
  env.gen[0].clear();
  foreach (lines[i]) env.gen[0].lines.push_back(lines[i]);
  traffic(0, 500, 0, 0, 1000);
  cycles(20000);
  done0 = env.host[0].n_done;
  others_behind(STRIDE_WINDOW, tput, p50, p99, chan_tput);
  done = env.host[0].n_done - done0;
  env.gen[0].enable = 0;
endtask

function void show_channels(string what, real chan_tput[CHANS+1]);
  $display("%s: all hosts %0.4f lines a cycle on channel 0 and %0.4f on channel 1, host 0 %0.4f", what, chan_tput[0],
           chan_tput[1], chan_tput[CHANS]);
endfunction

// Host 0 streams at the stride while hosts 1 to 3 flood. The same host
// streaming random lines of the same channel at the same cap is measured too,
// which separates the cost of the stride from the bandwidth host 0 takes.
task t_stride();
  bit [51:0] lines[$];
  bit [51:0] spread[$];
  int chan0;
  bit [39:0] axi0;
  bit same = 1;
  real alone, striding, spreading;
  int p50[3], p99[3];
  real chan_tput[3][CHANS+1];
  real bound;
  longint done_stride, done_random;
  start();
  std_setup(8);

  // eight lines in flight per channel fill a set of the old fold twice over, and the
  // background requester, idle here, gives up its cap to leave room for the hosts'
  wr(R_BG_BASE + O_QOS_CAP, 32'h0);
  set_caps(8, 64, 64, 64);
  stride_lines(0, lines);
  foreach (lines[i]) begin
    int c;
    bit [39:0] a;
    bit [10:0] pb;
    void'(env.ref_model.route(0, lines[i], c, a, pb));
    if (i == 0) begin
      chan0 = c;
      axi0  = a;
    end
    if (c != chan0 || a[21:6] != axi0[21:6]) same = 0;
  end
  pd_log::check(lines.size() == 128 && same, "stride lines do not share one channel and channel line bits [15:0]");
  foreach (lines[i]) spread.push_back(line_on_chan(0, chan0));

  for (int h = 1; h < HOSTS; h++) flood(h);
  cycles(3000);
  others_behind(STRIDE_WINDOW, alone, p50[0], p99[0], chan_tput[0]);
  stream_host0(lines, striding, p50[1], p99[1], done_stride, chan_tput[1]);
  stream_host0(spread, spreading, p50[2], p99[2], done_random, chan_tput[2]);

  $display("hosts 1-3 alone: %0.4f lines a cycle, read latency p50 %0d p99 %0d", alone, p50[0], p99[0]);
  $display("hosts 1-3 with host 0 striding on channel %0d: %0.4f lines a cycle, p50 %0d p99 %0d; host 0 completed %0d",
           chan0, striding, p50[1], p99[1], done_stride);
  $display(
      "hosts 1-3 with host 0 on random lines of channel %0d: %0.4f lines a cycle, p50 %0d p99 %0d; host 0 completed %0d",
      chan0, spreading, p50[2], p99[2], done_random);
  show_channels("alone", chan_tput[0]);
  show_channels("striding", chan_tput[1]);
  show_channels("random lines", chan_tput[2]);

  // Hosts 1 to 3 send half their requests to each channel in order, so in steady
  // state each one's rate on channel 1 equals its rate on channel 0, and they
  // can take at most twice what host 0 leaves of channel 0. That caps the ratio
  // over the run without host 0, so it is reported and the same host on random
  // lines is the comparison that passes or fails.
  bound = 2.0 * (1.0 - chan_tput[1][CHANS]) / alone;
  pd_log::check(done_stride > 0 && done_random > 0, "host 0 made no progress");
  $display("FIGURE stride_others_throughput_ratio %0.4f of hosts 1-3 alone, at most %0.4f %s", striding / alone, bound,
           "with their requests split evenly over both channels");
  perf("stride_over_random_others_throughput_ratio", striding / spreading, 0.97, striding / spreading >= 0.97);
  $display("hosts 1-3 p99 read latency %0d alone, %0d with the strider, %0d with random lines", p99[0], p99[1], p99[2]);
endtask
