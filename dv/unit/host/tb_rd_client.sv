// Read client model: random legal bursts in its own region, checks every beat against the
// memory pattern and rejects any response it is not waiting for
module tb_rd_client
  import qh_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    qh_axi_rd_if.client rd
);

  typedef struct {
    logic [AXI_AW-1:0]   addr;
    logic [AXI_LENW-1:0] len;
    int unsigned         beat;
  } request_t;

  // Knobs
  bit enable = 0;
  int unsigned rate_pct = 30;
  int unsigned error_pct = 0;
  logic [AXI_AW-1:0] region = 64'h0;

  // Results
  int unsigned errors = 0;
  int unsigned issued = 0;
  int unsigned completed = 0;
  int unsigned error_beats = 0;

  request_t open[logic [CLIENT_TAG_W-1:0]];
  logic epoch = 1'b0;
  logic [CLIENT_TAG_W-2:0] next_tag = '0;

  function automatic logic [AXI_DW-1:0] pattern(input logic [AXI_AW-7:0] line);
    return {8{line, 6'd0}};
  endfunction

  task automatic new_request();
    logic [AXI_AW-1:0] addr;
    logic [AXI_LENW-1:0] len;
    int unsigned first;
    len   = AXI_LENW'($urandom % 16);
    first = $urandom % (64 - int'(len));
    addr  = region + {$urandom % 256, 12'h0} + AXI_AW'(first * 64);
    if ($urandom % 100 < error_pct) addr[47] = 1'b1;
    rd.ar_addr  <= addr;
    rd.ar_len   <= len;
    rd.ar_tag   <= {epoch, next_tag};
    rd.ar_valid <= 1'b1;
    next_tag = next_tag + 1'b1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rd.ar_valid <= 1'b0;
      if (open.num() != 0) begin
        open.delete();
        epoch <= !epoch;
      end
    end else begin
      if (rd.ar_valid && rd.ar_ready) begin
        request_t r;
        r.addr = rd.ar_addr;
        r.len = rd.ar_len;
        r.beat = 0;
        open[rd.ar_tag] = r;
        issued++;
        rd.ar_valid <= 1'b0;
      end
      if ((!rd.ar_valid || rd.ar_ready) && enable && open.num() < 100 && !open.exists(
              {epoch, next_tag}
          ) && ($urandom % 100 < rate_pct)) begin
        new_request();
      end

      if (rd.r_valid) begin
        if (!open.exists(rd.r_tag)) begin
          $display("ERROR: rd client %0d: response with tag %h not waited for", INDEX, rd.r_tag);
          errors++;
        end else begin
          request_t r;
          logic [AXI_AW-7:0] line;
          r = open[rd.r_tag];
          line = r.addr[AXI_AW-1:6] + (AXI_AW - 6)'(r.beat);
          if (rd.r_resp != (r.addr[47] ? 2'b10 : 2'b00)) begin
            $display("ERROR: rd client %0d: resp %0d for addr %h", INDEX, rd.r_resp, r.addr);
            errors++;
          end
          if (rd.r_resp != 2'b00) error_beats++;
          if (rd.r_data != pattern(line)) begin
            $display("ERROR: rd client %0d: data mismatch at line %h", INDEX, line);
            errors++;
          end
          if (rd.r_last != (r.beat == int'(r.len))) begin
            $display("ERROR: rd client %0d: r_last %0d on beat %0d of %0d", INDEX, rd.r_last,
                     r.beat, r.len + 1);
            errors++;
          end
          if (r.beat == int'(r.len)) begin
            open.delete(rd.r_tag);
            completed++;
          end else begin
            r.beat++;
            open[rd.r_tag] = r;
          end
        end
      end
    end
  end

  function automatic int unsigned pending();
    return open.num() + int'(rd.ar_valid);
  endfunction

endmodule
