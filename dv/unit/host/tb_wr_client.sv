// Write client model: random legal bursts to fresh lines of its own region, whole bursts back
// to back, and a record of every write whose B response came back
module tb_wr_client
  import qh_pkg::*;
#(
    parameter int unsigned INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    qh_axi_wr_if.client wr
);

  typedef struct {
    logic [AXI_AW-1:0]   addr;
    logic [AXI_LENW-1:0] len;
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
  request_t done[$];

  request_t open[logic [CLIENT_TAG_W-1:0]];
  request_t beats_due[$];
  int unsigned beat = 0;
  logic epoch = 1'b0;
  logic [CLIENT_TAG_W-2:0] next_tag = '0;
  logic [AXI_AW-7:0] next_line = '0;

  function automatic logic [AXI_DW-1:0] payload(input logic [AXI_AW-7:0] line);
    return {8{~line, 6'(INDEX)}};
  endfunction

  task automatic new_request();
    logic [  AXI_AW-1:0] addr;
    logic [AXI_LENW-1:0] len;
    len = AXI_LENW'($urandom % 16);
    if (int'(next_line[5:0]) + int'(len) > 63) next_line = {next_line[AXI_AW-7:6] + 1'b1, 6'd0};
    addr = region + {next_line, 6'd0};
    next_line = next_line + (AXI_AW - 6)'(len) + 1'b1;
    if ($urandom % 100 < error_pct) addr[47] = 1'b1;
    wr.aw_addr  <= addr;
    wr.aw_len   <= len;
    wr.aw_tag   <= {epoch, next_tag};
    wr.aw_valid <= 1'b1;
    next_tag = next_tag + 1'b1;
  endtask

  always_comb begin
    wr.w_valid = (beats_due.size() != 0);
    wr.w_data  = '0;
    wr.w_strb  = '0;
    wr.w_last  = 1'b0;
    if (beats_due.size() != 0) begin
      wr.w_data = payload(beats_due[0].addr[AXI_AW-1:6] + (AXI_AW - 6)'(beat));
      wr.w_strb = '1;
      wr.w_last = (beat == int'(beats_due[0].len));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr.aw_valid <= 1'b0;
      beats_due.delete();
      beat = 0;
      if (open.num() != 0) begin
        open.delete();
        epoch <= !epoch;
      end
    end else begin
      if (wr.w_valid && wr.w_ready) begin
        if (beat == int'(beats_due[0].len)) begin
          void'(beats_due.pop_front());
          beat = 0;
        end else begin
          beat++;
        end
      end
      if (wr.aw_valid && wr.aw_ready) begin
        request_t r;
        r.addr = wr.aw_addr;
        r.len = wr.aw_len;
        open[wr.aw_tag] = r;
        beats_due.push_back(r);
        issued++;
        wr.aw_valid <= 1'b0;
      end
      if ((!wr.aw_valid || wr.aw_ready) && enable && open.num() < 100 && !open.exists(
              {epoch, next_tag}
          ) && ($urandom % 100 < rate_pct)) begin
        new_request();
      end

      if (wr.b_valid) begin
        if (!open.exists(wr.b_tag)) begin
          $display("ERROR: wr client %0d: response with tag %h not waited for", INDEX, wr.b_tag);
          errors++;
        end else begin
          if (wr.b_resp != (open[wr.b_tag].addr[47] ? 2'b10 : 2'b00)) begin
            $display("ERROR: wr client %0d: resp %0d", INDEX, wr.b_resp);
            errors++;
          end
          if (!open[wr.b_tag].addr[47]) done.push_back(open[wr.b_tag]);
          open.delete(wr.b_tag);
          completed++;
        end
      end
    end
  end

  function automatic int unsigned pending();
    return open.num() + int'(wr.aw_valid);
  endfunction

endmodule
