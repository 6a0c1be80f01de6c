// ============================================================================
// vl_tb_util.svh : random source, trace writer and test log
// ============================================================================

// ----------------------------------------------------------------------------
// Random source
// ----------------------------------------------------------------------------
// A SplitMix64 sequence drives all stimulus so that every simulator draws the
// same samples and transfers from the same seed.
class vl_rng;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed;
  endfunction

  function longint unsigned next();
    longint unsigned z;
    state += 64'h9E37_79B9_7F4A_7C15;
    z = state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function int below(int limit);
    if (limit <= 1) return 0;
    return int'(next() % 64'(limit));
  endfunction

  function int range(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function bit chance(int per_mille);
    return below(1000) < per_mille;
  endfunction

  function real uniform();
    return real'(next() >> 11) / 9007199254740992.0;
  endfunction

  function bit [31:0] word();
    return next() >> 32;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Trace writer
// ----------------------------------------------------------------------------
class vl_trace;
  int fd;

  function bit open(string path);
    fd = $fopen(path, "w");
    return fd != 0;
  endfunction

  function void param(string key, string value);
    if (fd != 0) $fwrite(fd, "P %s %s\n", key, value);
  endfunction

  function void param_int(string key, int value);
    if (fd != 0) $fwrite(fd, "P %s %0d\n", key, value);
  endfunction

  function void released();
    if (fd != 0) $fwrite(fd, "R\n");
  endfunction

  function void reset_after(int edge_num);
    if (fd != 0) $fwrite(fd, "X %0d\n", edge_num);
  endfunction

  function void input_slot(int edge_num, bit ready, bit valid, shortint i, shortint q);
    if (fd != 0) $fwrite(fd, "I %0d %0d %0d %0d %0d\n", edge_num, ready, valid, i, q);
  endfunction

  function void apb(int edge_num, bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                    bit err);
    if (fd == 0) return;
    if (write) $fwrite(fd, "A %0d W %03x %08x %1x %0d\n", edge_num, addr, data, strb, err);
    else $fwrite(fd, "A %0d R %03x %08x - %0d\n", edge_num, addr, data, err);
  endfunction

  function void dac(int edge_num, bit valid, shortint i, shortint q);
    if (fd != 0) $fwrite(fd, "D %0d %0d %0d %0d\n", edge_num, valid, i, q);
  endfunction

  function void feedback(int edge_num, bit valid, shortint i, shortint q);
    if (fd != 0) $fwrite(fd, "F %0d %0d %0d %0d\n", edge_num, valid, i, q);
  endfunction

  // Written at edge 0 and whenever the CFR hold sampled at an edge changes
  function void hold(int edge_num, bit value);
    if (fd != 0) $fwrite(fd, "H %0d %0d\n", edge_num, value);
  endfunction

  function void comment(string text);
    if (fd != 0) $fwrite(fd, "C %s\n", text);
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Test log, errors and cover counts
// ----------------------------------------------------------------------------
localparam int ERROR_PRINT_LIMIT = 20;

vl_trace     trace = new();
int unsigned error_count = 0;
string       first_error = "";
int          cover_count[string];

function automatic void tb_error(string text);
  error_count++;
  if (first_error == "") first_error = text;
  if (error_count <= ERROR_PRINT_LIMIT) begin
    $display("ERROR %s", text);
    trace.comment({"error ", text});
  end
endfunction

function automatic void tb_note(string text);
  $display("tb: %s", text);
  trace.comment(text);
endfunction

function automatic void cover_hit(string name);
  if (cover_count.exists(name)) cover_count[name]++;
  else cover_count[name] = 1;
endfunction

function automatic shortint saturate16(longint value);
  if (value > 32767) return 32767;
  if (value < -32768) return -32768;
  return shortint'(value);
endfunction

function automatic int round_real(real value);
  return (value >= 0.0) ? $rtoi(value + 0.5) : -$rtoi(0.5 - value);
endfunction
