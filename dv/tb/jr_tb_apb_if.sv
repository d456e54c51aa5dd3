// APB4 signals between the host model and the block
interface jr_tb_apb_if (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_irq
);
  import "DPI-C" function int unsigned jr_tb_reg(input string name);

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // IRQ_STATUS reads against o_irq. The interrupt is high exactly while an enabled status
  // bit is set, so the status read in an access phase must agree with o_irq in that cycle.
  // A read whose o_irq changed between its setup and access phases tells data of the access
  // phase from data held since the setup phase.
  logic [11:0] irq_status_addr;
  logic [11:0] irq_enable_addr;
  logic [31:0] irq_enable_seen;
  logic        setup_irq;
  int          irq_reads = 0;
  int          irq_phase_reads = 0;
  int          irq_read_errors = 0;

  initial begin
    irq_status_addr = 12'(jr_tb_reg("JR_REG_IRQ_STATUS"));
    irq_enable_addr = 12'(jr_tb_reg("JR_REG_IRQ_ENABLE"));
    irq_enable_seen = '0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_seen <= '0;
    end else begin
      if (psel && !penable) setup_irq <= i_irq;
      if (psel && penable && pready && !pslverr) begin
        if (pwrite && paddr == irq_enable_addr) begin
          for (int b = 0; b < 4; b++)
          if (pstrb[b]) irq_enable_seen[b*8+:8] <= pwdata[b*8+:8];
        end
        if (!pwrite && paddr == irq_status_addr) begin
          irq_reads++;
          if (setup_irq != i_irq) irq_phase_reads++;
          if (((prdata & irq_enable_seen) != 0) != i_irq) begin
            irq_read_errors++;
            if (irq_read_errors <= 4)
              $error(
                  "apb: IRQ_STATUS read %h with enables %h in an access phase where o_irq is %0d (%0d in the setup phase)",
                  prdata,
                  irq_enable_seen,
                  i_irq,
                  setup_irq
              );
          end
        end
      end
    end
  end

  // The one wait state allowed is in the first cycle after reset, while the block's own
  // registered reset still holds
  a_no_wait_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) psel && penable && $past(
      i_rst_n
  ) |-> pready)
  else $error("apb: PREADY low in an access phase");

  a_response_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) psel && penable |-> !$isunknown(
      {pslverr, prdata}
  ))
  else $error("apb: response unknown in an access phase");

endinterface
