// REMOTE_BITBANG SOCKET
import "DPI-C" function int tb_bitbang_listen();
import "DPI-C" function int tb_bitbang_spawn(string tool, string command, string script, string log);
import "DPI-C" function int tb_bitbang_accept(int timeout_ms);
import "DPI-C" function int tb_bitbang_get(int timeout_ms);
import "DPI-C" function int tb_bitbang_put(int value);
import "DPI-C" function int tb_bitbang_finish(int timeout_ms);
import "DPI-C" function string tb_bitbang_error();
import "DPI-C" function int tb_bitbang_remove(string path);

// REMOTE_BITBANG SERVER
// Serves one OpenOCD session on the JTAG pins. Every pin write lasts half a TCK period of
// clk, so the TAP sees the same TCK as from tb_jtag. A missing tool, a refused connection,
// a silent tool and an unknown command all fail the session.
class tb_bitbang;
  tb_jtag jtag;
  int timeout_ms = 60_000;  // wall-clock wait for the next command
  int writes;
  int samples;
  int resets;
  int exit_status;
  string log;  // tool output, named after the port
  string problems[$];

  function new(tb_jtag jtag);
    this.jtag = jtag;
  endfunction

  function void problem(string text);
    problems.push_back(text);
    $display("[%0d] BITBANG: %s", cycle, text);
  endfunction

  // TCK is held low between commands, so a slow tool only stretches the low phase.
  task write_pins(int code);
    @(negedge jtag.sys.clk);
    jtag.vif.tck = code[2];
    jtag.vif.tms = code[1];
    jtag.vif.tdi = code[0];
    jtag.wait_clk(jtag.half - 1);
    writes++;
  endtask

  // The tool gets its own port and no server ports, so sessions running side by side never
  // meet. A tool that does not connect is started once more before the session fails.
  task connect(string tool, string setup, string script, string log_prefix, output bit connected);
    connected = 0;
    for (int attempt = 0; attempt < 2 && !connected; attempt++) begin
      int port = tb_bitbang_listen();
      string command;
      if (port <= 0) begin
        problem($sformatf("no listening socket: %s", tb_bitbang_error()));
        return;
      end
      log = $sformatf("%s_%0d.log", log_prefix, port);
      command = $sformatf({"adapter driver remote_bitbang; remote_bitbang host 127.0.0.1; remote_bitbang port %0d; ",
                           "gdb_port disabled; telnet_port disabled; tcl_port disabled; %s"}, port, setup);
      $display("[%0d] BITBANG: %s -c \"%s\" -f %s > %s", cycle, tool, command, script, log);
      if (tb_bitbang_spawn(tool, command, script, log) != 0) begin
        problem($sformatf("cannot start %s: %s", tool, tb_bitbang_error()));
        void'(tb_bitbang_finish(0));
        return;
      end
      connected = tb_bitbang_accept(timeout_ms) == 0;
      if (connected) return;
      $display("[%0d] BITBANG: %s did not connect (%s), attempt %0d", cycle, tool, tb_bitbang_error(), attempt + 1);
      exit_status = tb_bitbang_finish(5000);
    end
    problem($sformatf("%s did not connect twice, log %s", tool, log));
  endtask

  task serve(string tool, string setup, string script, string log_prefix);
    bit connected;
    connect(tool, setup, script, log_prefix, connected);
    if (!connected) return;

    forever begin
      int code = tb_bitbang_get(timeout_ms);
      if (code == -2) break;
      if (code < 0) begin
        problem($sformatf("session stalled: %s", tb_bitbang_error()));
        break;
      end
      if (code >= "0" && code <= "7") write_pins(code - "0");
      else if (code == "R") begin
        samples++;
        if (tb_bitbang_put(jtag.vif.tdo === 1'b1 ? "1" : "0") != 0) begin
          problem($sformatf("cannot answer a sample: %s", tb_bitbang_error()));
          break;
        end
      end else if (code >= "r" && code <= "u") begin
        // r to u: trst and srst as two bits, trst high; srst has no pin here
        jtag.wait_clk(1);
        jtag.vif.trst_n = !((code - "r") >= 2);
        if (!jtag.vif.trst_n) jtag.forget();
        resets++;
      end else if (code == "Q") break;
      else if (code != "B" && code != "b") problem($sformatf("unknown command 0x%02h", code));
    end
    exit_status = tb_bitbang_finish(10_000);
    if (exit_status != 0) problem($sformatf("%s exit status %0d %s", tool, exit_status, tb_bitbang_error()));
  endtask
endclass
