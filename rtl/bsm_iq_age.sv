// Issue-queue age matrix and oldest-first select

module bsm_iq_age
  import bsm_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic [GROUP_WIDTH-1:0][IQ_ENTRIES-1:0] write_i,
    input  logic [  NUM_PORTS-1:0][IQ_ENTRIES-1:0] request_i,
    output logic [  NUM_PORTS-1:0][IQ_ENTRIES-1:0] grant_o
);

  // older_q[i][j] is set when entry i is older than entry j
  logic [IQ_ENTRIES-1:0][IQ_ENTRIES-1:0] older_q;
  logic [IQ_ENTRIES-1:0][IQ_ENTRIES-1:0] older_d;
  logic [IQ_ENTRIES-1:0]                 written;
  logic [IQ_ENTRIES-1:0][IQ_ENTRIES-1:0] written_later;

  // Mark entries written this cycle and, per entry, the writes in later slots
  always_comb begin
    written = '0;
    written_later = '0;
    for (int slot = 0; slot < GROUP_WIDTH; slot++) begin
      written = written | write_i[slot];
      for (int entry = 0; entry < IQ_ENTRIES; entry++) begin
        if (write_i[slot][entry]) begin
          for (int later = slot + 1; later < GROUP_WIDTH; later++) begin
            written_later[entry] = written_later[entry] | write_i[later];
          end
        end
      end
    end
  end

  // Age new entries behind every existing one and in slot order among themselves
  always_comb begin
    for (int row = 0; row < IQ_ENTRIES; row++) begin
      for (int col = 0; col < IQ_ENTRIES; col++) begin
        if (written[row]) begin
          older_d[row][col] = written_later[row][col];
        end else if (written[col]) begin
          older_d[row][col] = 1'b1;
        end else begin
          older_d[row][col] = older_q[row][col];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (|written) begin
      older_q <= older_d;
    end
  end

  // Grant each port the requester that no other requester is older than
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int entry = 0; entry < IQ_ENTRIES; entry++) begin
        logic blocked;
        blocked = 1'b0;
        for (int other = 0; other < IQ_ENTRIES; other++) begin
          if (other != entry) begin
            blocked = blocked | (request_i[port][other] & older_q[other][entry]);
          end
        end
        grant_o[port][entry] = request_i[port][entry] & ~blocked;
      end
    end
  end

endmodule
