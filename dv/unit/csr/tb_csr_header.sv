// Register header check on pyl2_csr: runs the steps that csr_header_check.c builds from
// include/pyl2_regs.h (APB transfers, error reports, events, block outputs) and returns
// each result to it.

module tb_csr_header;
  import pyl2_pkg::*;

  localparam int unsigned FABRIC_ERR_SRCS = 1;
  localparam int unsigned MEM_ERR_SRCS = 2 * MEM_PORTS;
  localparam int unsigned REPORT_DELAY = 16;  // spec: an error reaches its log within 16 cycles

  // Step kinds and names, as in csr_header_check.c
  localparam int STEP_WRITE = 0;
  localparam int STEP_READ = 1;
  localparam int STEP_ERROR = 2;
  localparam int STEP_EVENT = 3;
  localparam int STEP_CMO_FINISH = 4;
  localparam int STEP_OBSERVE = 5;
  localparam int FROM_BANK = 0;
  localparam int FROM_FABRIC = 1;
  localparam int FROM_MEMORY = 2;
  localparam int EV_PROBES = 3;
  localparam int EV_INJECTED = 8;

  import "DPI-C" function void header_plan(
    input int clients,
    input int banks,
    input int ways,
    input int kib,
    input int mshrs,
    input int data_bits,
    input int addr_bits
  );
  import "DPI-C" function int header_next(
    output int kind,
    output int addr,
    output int data,
    output int strb,
    output int arg0,
    output int arg1,
    output int arg2,
    output int arg3,
    output longint line
  );
  import "DPI-C" function void header_result(
    input int value,
    input int error
  );
  import "DPI-C" function int header_report(output int passed);

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = ~clk_i;

  logic psel_i = 1'b0;
  logic penable_i = 1'b0;
  logic pwrite_i = 1'b0;
  logic [APB_ADDR_BITS-1:0] paddr_i = '0;
  logic [31:0] pwdata_i = '0;
  logic [3:0] pstrb_i = '0;
  logic [31:0] prdata_o;
  logic pready_o;
  logic pslverr_o;
  evt_t [BANKS-1:0] bank_evt_i = '0;
  logic [CLIENTS-1:0] b_sent_i = '0;
  err_rpt_t [BANKS-1:0][BANK_ERR_SRCS-1:0] bank_err_i = '0;
  err_rpt_t [FABRIC_ERR_SRCS-1:0] fabric_err_i = '0;
  err_rpt_t [MEM_ERR_SRCS-1:0] mem_err_i = '0;
  err_rpt_t dma_err_i = '0;
  logic [BANKS-1:0] bank_injected_i = '0;
  cfg_t cfg_o;
  logic irq_o;
  logic cmo_start;
  cmo_cmd_t cmo_cmd;
  logic cmo_finish = 1'b0;
  logic cmo_error = 1'b0;

  pyl2_csr #(
      .FABRIC_ERR_SRCS(FABRIC_ERR_SRCS),
      .MEM_ERR_SRCS(MEM_ERR_SRCS)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(3'b000),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .bank_evt_i(bank_evt_i),
      .b_sent_i(b_sent_i),
      .bank_err_i(bank_err_i),
      .fabric_err_i(fabric_err_i),
      .mem_err_i(mem_err_i),
      .dma_err_i(dma_err_i),
      .bank_injected_i(bank_injected_i),
      .cfg_o(cfg_o),
      .irq_o(irq_o),
      .cmo_start_o(cmo_start),
      .cmo_cmd_o(cmo_cmd),
      .cmo_finish_i(cmo_finish),
      .cmo_error_i(cmo_error)
  );

  // Stand-in maintenance engine: keeps the command it was started with until told to end it
  cmo_cmd_t started_cmd;
  always @(posedge clk_i) if (cmo_start) started_cmd <= cmo_cmd;

  // APB access phase results, sampled at the edge that ends it
  logic [31:0] sampled_rdata;
  logic sampled_error;
  logic sampled_ready;
  always @(posedge clk_i) begin
    if (psel_i && penable_i) begin
      sampled_rdata <= prdata_o;
      sampled_error <= pslverr_o;
      sampled_ready <= pready_o;
    end
  end

  task automatic apb(input bit write, input int addr, input logic [31:0] wdata, input logic [3:0] strb,
                     output logic [31:0] rdata, output bit error);
    @(negedge clk_i);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = write;
    paddr_i = APB_ADDR_BITS'(addr);
    pwdata_i = wdata;
    pstrb_i = write ? strb : 4'b0000;
    @(negedge clk_i);
    penable_i = 1'b1;
    @(negedge clk_i);
    psel_i = 1'b0;
    penable_i = 1'b0;
    rdata = sampled_rdata;
    error = sampled_error;
    if (sampled_ready !== 1'b1) begin
      $display("  header check: FAIL PREADY not 1 at 0x%03h", addr);
      bench_errors++;
    end
  endtask

  int bench_errors = 0;

  function automatic err_kind_e kind_of(input int name);
    case (name)
      0: return ERR_DATA_CE;
      1: return ERR_DATA_UE;
      2: return ERR_TAG_PARITY;
      3: return ERR_MEM_READ;
      4: return ERR_MEM_WRITE;
      5: return ERR_PROTOCOL;
      default: return ERR_POISON_IN;
    endcase
  endfunction

  // One cycle of one error report, then the time the specification allows to reach the log
  task automatic error_report(input int from, input int name, input int client, input int bank, input int set,
                              input int way, input longint line);
    err_rpt_t rpt;
    rpt.valid = 1'b1;
    rpt.kind = kind_of(name);
    rpt.client = client_t'(client);
    rpt.set = set_t'(set);
    rpt.way = way_t'(way);
    rpt.line = line_t'(line);
    @(negedge clk_i);
    if (from == FROM_BANK) bank_err_i[bank][0] = rpt;
    else if (from == FROM_FABRIC) fabric_err_i[0] = rpt;
    else if (from == FROM_MEMORY) mem_err_i[0] = rpt;
    else dma_err_i = rpt;
    @(negedge clk_i);
    bank_err_i = '0;
    fabric_err_i = '0;
    mem_err_i = '0;
    dma_err_i = '0;
    repeat (REPORT_DELAY) @(posedge clk_i);
  endtask

  // One cycle of one event: the counter table's order, then the bank's injection report
  task automatic event_pulse(input int name, input int index);
    @(negedge clk_i);
    if (name == EV_PROBES) b_sent_i[index] = 1'b1;
    else if (name == EV_INJECTED) bank_injected_i[index] = 1'b1;
    else begin
      case (name)
        0: bank_evt_i[index].hit = 1'b1;
        1: bank_evt_i[index].miss = 1'b1;
        2: bank_evt_i[index].writeback = 1'b1;
        4: bank_evt_i[index].pf_issued = 1'b1;
        5: bank_evt_i[index].pf_useful = 1'b1;
        6: bank_evt_i[index].dma_read = 1'b1;
        default: bank_evt_i[index].dma_write = 1'b1;
      endcase
    end
    @(negedge clk_i);
    bank_evt_i = '0;
    b_sent_i = '0;
    bank_injected_i = '0;
    repeat (REPORT_DELAY) @(posedge clk_i);
  endtask

  task automatic finish_command(input bit with_error);
    @(negedge clk_i);
    cmo_finish = 1'b1;
    cmo_error  = with_error;
    @(negedge clk_i);
    cmo_finish = 1'b0;
    cmo_error  = 1'b0;
    @(posedge clk_i);
  endtask

  function automatic int observation(input int name, input int index);
    case (name)
      0: return int'(cfg_o.pf_enable);
      1: return int'(cfg_o.scrub_enable);
      2: return int'(cfg_o.pf_threshold);
      3: return int'(cfg_o.scrub_interval);
      4: return int'(cfg_o.part_mask[index]);
      5: return int'(irq_o);
      6: return int'(cfg_o.inject_arm);
      7: return int'(cfg_o.inject_double);
      8: return int'(cfg_o.inject_tag);
      9: return int'(cfg_o.inject_way);
      10:
      return (started_cmd.op == CMO_OP_CLEAN) ? 0 : (started_cmd.op == CMO_OP_INVAL) ? 1 :
          (started_cmd.op == CMO_OP_FLUSH) ? 2 : 3;
      11:
      return (started_cmd.scope == CMO_SCOPE_ADDR) ? 0 : (started_cmd.scope == CMO_SCOPE_SETWAY) ? 1 :
          (started_cmd.scope == CMO_SCOPE_ALL) ? 2 : 3;
      12: return int'(32'(started_cmd.line));  // line bits [31:0]
      13: return int'(started_cmd.set);
      14: return int'(started_cmd.way);
      default: return int'(started_cmd.bank);
    endcase
  endfunction

  initial begin
    int kind, addr, data, strb, arg0, arg1, arg2, arg3;
    longint line;
    logic [31:0] rdata;
    bit error;
    int passed;
    int failed;
    header_plan(CLIENTS, BANKS, WAYS, KIB, MSHRS, DATA_BITS, ADDR_BITS);
    repeat (3) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (2) @(posedge clk_i);
    while (header_next(kind, addr, data, strb, arg0, arg1, arg2, arg3, line) != 0) begin
      case (kind)
        STEP_WRITE, STEP_READ: begin
          apb(kind == STEP_WRITE, addr, data, 4'(strb), rdata, error);
          header_result(int'(rdata), int'(error));
        end
        STEP_ERROR: begin
          error_report(arg0, arg1, arg2, arg3, data, strb, line);
          header_result(0, 0);
        end
        STEP_EVENT: begin
          event_pulse(arg0, arg1);
          header_result(0, 0);
        end
        STEP_CMO_FINISH: begin
          finish_command(arg0 != 0);
          header_result(0, 0);
        end
        STEP_OBSERVE: header_result(observation(arg0, arg1), 0);
        default: begin
          $display("  header check: FAIL unknown step kind %0d", kind);
          bench_errors++;
          header_result(0, 0);
        end
      endcase
    end
    failed = header_report(passed);
    if (bench_errors != 0) begin
      $display("FAIL header_bench (%0d errors)", bench_errors);
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL timeout");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
