// Loopback run: set-up, traffic, end and verdict

string mode;
string traffic;
string out_dir;
int log_fd;
int unsigned msdus_each_way;
longint watchdog_cycles = 200_000_000;
longint stall_cycles = 3_000_000;
longint settle_cycles = 1_200_000;
int unsigned errors = 0;

function automatic void fail(input string what);
  errors++;
  $display("[%0d] ERROR %s", cycle, what);
endfunction

// Identity, sessions and traffic of both hosts
function automatic void configure();
  for (int s = 0; s < SESSIONS; s++) begin
    logic [11:0] down_ssn;
    logic [11:0] up_ssn;
    down_ssn = 12'(4000 + 61 * s);
    up_ssn = 12'(3990 + 173 * s);
    g_block[AP].u_host.tx_ssn[s] = down_ssn;
    g_block[CLIENT].u_host.rx_ssn[s] = down_ssn;
    g_block[CLIENT].u_host.tx_ssn[s] = up_ssn;
    g_block[AP].u_host.rx_ssn[s] = up_ssn;
    if (traffic != "up")
      g_block[AP].u_host.msdus_per_session[s] = (msdus_each_way + SESSIONS - 1 - s) / SESSIONS;
    if (traffic != "down")
      g_block[CLIENT].u_host.msdus_per_session[s] = (msdus_each_way + SESSIONS - 1 - s) / SESSIONS;
  end
  g_block[AP].u_host.name = "ap";
  g_block[AP].u_host.own_addr = AP_ADDR;
  g_block[AP].u_host.peer_addr = CLIENT_ADDR;
  g_block[AP].u_host.bssid = AP_ADDR;
  g_block[AP].u_host.peer_station = CLIENT_STATION_AT_AP;
  g_block[AP].u_host.peer_rate = vht_rate(9, 2, BW_80, 1'b1, 1'b1);
  g_block[CLIENT].u_host.name = "client";
  g_block[CLIENT].u_host.own_addr = CLIENT_ADDR;
  g_block[CLIENT].u_host.peer_addr = AP_ADDR;
  g_block[CLIENT].u_host.bssid = AP_ADDR;
  g_block[CLIENT].u_host.peer_station = AP_STATION_AT_CLIENT;
  g_block[CLIENT].u_host.peer_rate = vht_rate(8, 2, BW_80, 1'b1, 1'b1);
  g_block[AP].u_link.name = "down";
  g_block[CLIENT].u_link.name = "up";
  g_block[AP].u_host.u_mem.name = "ap_mem";
  g_block[CLIENT].u_host.u_mem.name = "client_mem";
  g_block[AP].u_host.log_fd = log_fd;
  g_block[CLIENT].u_host.log_fd = log_fd;
  g_block[AP].u_link.log_fd = log_fd;
  g_block[CLIENT].u_link.log_fd = log_fd;
  g_block[AP].u_host.u_mem.log_fd = log_fd;
  g_block[CLIENT].u_host.u_mem.log_fd = log_fd;
endfunction

// Error mix of the soak on both links and both host memories
function automatic void set_error_mix();
  g_block[AP].u_link.fcs_per_mille = 50;
  g_block[AP].u_link.delim_per_mille = 10;
  g_block[AP].u_link.ba_lost_per_mille = 20;
  g_block[CLIENT].u_link.fcs_per_mille = 50;
  g_block[CLIENT].u_link.delim_per_mille = 10;
  g_block[CLIENT].u_link.ba_lost_per_mille = 20;
  g_block[AP].u_host.u_mem.error_reads_min = 500;
  g_block[AP].u_host.u_mem.error_reads_max = 1500;
  g_block[CLIENT].u_host.u_mem.error_reads_min = 500;
  g_block[CLIENT].u_host.u_mem.error_reads_max = 1500;
endfunction

// Pairwise keys on both blocks: the downlink sends CCMP-128 with key ID 0 and the uplink
// GCMP-256 with key ID 1. Keys belong to a station, and a station with a key refuses
// plaintext data, so one peer pair carries at most these two ciphers at once.
function automatic void set_keys();
  logic [255:0] ccmp_key;
  logic [255:0] gcmp_key;
  ccmp_key = {128'd0, $urandom, $urandom, $urandom, $urandom};
  gcmp_key = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  g_block[AP].u_host.keys_on = 1'b1;
  g_block[AP].u_host.key_cipher = '{1'b0, 1'b1};
  g_block[AP].u_host.key_value = '{ccmp_key, gcmp_key};
  g_block[CLIENT].u_host.keys_on = 1'b1;
  g_block[CLIENT].u_host.key_cipher = '{1'b0, 1'b1};
  g_block[CLIENT].u_host.key_value = '{ccmp_key, gcmp_key};
  g_block[AP].u_host.tx_key_id = 1'b0;
  g_block[CLIENT].u_host.tx_key_id = 1'b1;
endfunction

// Every MSDU completed at the sender, and every acknowledged one delivered
function automatic bit all_done();
  return g_block[AP].u_host.tx_cpls == g_block[AP].u_host.queued_total &&
      g_block[CLIENT].u_host.rx_delivered >= g_block[AP].u_host.tx_cpls_ok &&
      g_block[CLIENT].u_host.tx_cpls == g_block[CLIENT].u_host.queued_total &&
      g_block[AP].u_host.rx_delivered >= g_block[CLIENT].u_host.tx_cpls_ok;
endfunction

function automatic bit all_sent();
  return g_block[AP].u_host.tx_cpls == g_block[AP].u_host.queued_total &&
      g_block[CLIENT].u_host.tx_cpls == g_block[CLIENT].u_host.queued_total;
endfunction

function automatic longint last_activity();
  longint latest[$];
  latest = '{g_block[AP].u_host.last_tx_cpl_cycle, g_block[AP].u_host.last_rx_cycle,
             g_block[CLIENT].u_host.last_tx_cpl_cycle, g_block[CLIENT].u_host.last_rx_cycle};
  return latest.max()[0];
endfunction

function automatic void report_progress();
  $display("[%0d] %s: ap sent %0d/%0d (ok %0d, dropped %0d) delivered %0d; client sent %0d/%0d (ok %0d, dropped %0d) delivered %0d; PPDUs down %0d up %0d",
           cycle, mode, g_block[AP].u_host.tx_cpls, g_block[AP].u_host.queued_total,
           g_block[AP].u_host.tx_cpls_ok, g_block[AP].u_host.tx_cpls_dropped,
           g_block[CLIENT].u_host.rx_delivered, g_block[CLIENT].u_host.tx_cpls,
           g_block[CLIENT].u_host.queued_total, g_block[CLIENT].u_host.tx_cpls_ok,
           g_block[CLIENT].u_host.tx_cpls_dropped, g_block[AP].u_host.rx_delivered,
           g_block[AP].u_link.ppdus, g_block[CLIENT].u_link.ppdus);
endfunction

// Wait until every MSDU is resolved, or a stall or the watchdog ends the run
task automatic wait_done();
  longint quiet_since;
  quiet_since = -1;
  forever begin
    repeat (1000) @(posedge clk);
    $fflush(log_fd);
    if (cycle % 1_000_000 < 1000) report_progress();
    if (all_done()) begin
      if (quiet_since < 0) quiet_since = cycle;
      if (cycle - quiet_since > 100 * CYC_PER_US && cycle - last_activity() > 100 * CYC_PER_US) break;
    end else begin
      quiet_since = -1;
    end

    // Leave an acknowledged MSDU that never arrives to the checker once a hole timeout has passed
    if (all_sent() && cycle - last_activity() > settle_cycles) begin
      $display("[%0d] %s: every MSDU completed at its sender, no delivery for %0d cycles", cycle,
               mode, settle_cycles);
      break;
    end
    if (cycle - last_activity() > stall_cycles) begin
      fail($sformatf("no completion in either host for %0d cycles", stall_cycles));
      break;
    end
    if (cycle > watchdog_cycles) begin
      fail($sformatf("watchdog at %0d cycles", watchdog_cycles));
      break;
    end
  end
endtask

task automatic finish_run();
  int unsigned link_errors;
  int unsigned mem_errors;
  link_errors = g_block[AP].u_link.errors + g_block[CLIENT].u_link.errors;
  mem_errors = g_block[AP].u_host.u_mem.protocol_errors + g_block[CLIENT].u_host.u_mem.protocol_errors;
  errors += link_errors + mem_errors + g_block[AP].u_host.errors + g_block[CLIENT].u_host.errors;
  report_progress();
  g_block[AP].u_link.report(mode);
  g_block[CLIENT].u_link.report(mode);
  g_block[AP].u_host.u_mem.report(mode);
  g_block[CLIENT].u_host.u_mem.report(mode);
  $fwrite(log_fd, "END %0d %0d\n", cycle, errors);
  $fclose(log_fd);
  if (errors == 0) begin
    $display("PASS loop_%s (testbench checks, %0d cycles)", mode, cycle);
    $finish;
  end else begin
    $display("FAIL loop_%s: %0d errors", mode, errors);
    $fatal(1, "loop_%s failed", mode);
  end
endtask

initial begin
  $assertoff;
  rst_n = 1'b1;
  if (!$value$plusargs("mode=%s", mode)) mode = "smoke";
  if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
  void'($value$plusargs("watchdog=%d", watchdog_cycles));
  // Traffic both ways unless +traffic=down or +traffic=up narrows it
  if (!$value$plusargs("traffic=%s", traffic)) traffic = "both";
  msdus_each_way = mode == "smoke" ? 32 : 2500;
  void'($value$plusargs("msdus=%d", msdus_each_way));
  log_fd = $fopen({out_dir, "/loop_log.txt"}, "w");
  $fwrite(log_fd, "INFO mode %s msdus %0d sessions %0d traffic %s\n", mode, msdus_each_way,
          SESSIONS, traffic);
  configure();
  if (mode != "smoke") begin
    set_error_mix();
    set_keys();
  end
  $display("[0] loop_%s: %0d MSDUs each way on %0d sessions, traffic %s", mode, msdus_each_way,
           SESSIONS, traffic);

  // Reset from random power-up state, asserted before the first edge
  #2 rst_n = 1'b0;
  @(negedge clk);
  repeat (20) @(posedge clk);
  $asserton;
  rst_n <= 1'b1;

  fork
    g_block[AP].u_host.setup();
    g_block[CLIENT].u_host.setup();
  join
  $display("[%0d] loop_%s: both blocks set up, traffic starts", cycle, mode);
  fork
    g_block[AP].u_host.run_traffic();
    g_block[CLIENT].u_host.run_traffic();
  join_none
  wait_done();
  g_block[AP].u_host.running = 1'b0;
  g_block[CLIENT].u_host.running = 1'b0;
  repeat (600) @(posedge clk);
  g_block[AP].u_host.log_counters();
  g_block[CLIENT].u_host.log_counters();
  finish_run();
end
