`ifdef CPN_FAULT_HOOKS
// REGISTER BLOCK UPSETS
// Flips one bit of the register of cpn_reg that reg_kind names, at the first
// falling edge from reg_after on where that register is live, so that the
// design holds the flipped bit at the next rising edge. The hook then disarms.
module cpn_reg_hook (
    input logic clk,
    input logic rst_n
);

  localparam logic [3:0] FetchJob = 4'd7;  // S_JOB of cpn_reg_fetch
  localparam logic [2:0] RecordWait = 3'd1;  // C_WAIT of cpn_reg_cpl
  localparam logic [2:0] RecordRequest = 3'd3;  // C_REQ of cpn_reg_cpl
  localparam int DescWaiting = 0;
  localparam int DescTaken = 1;
  localparam int FetchHead = 2;
  localparam int RecordTail = 3;
  localparam int DringTail = 4;
  localparam int FifoRecord = 5;
  localparam int FifoPointer = 6;
  localparam int RecordStatus = 7;
  localparam int RecordImage = 8;
  localparam int RecordAddress = 9;
  localparam int CringBase = 10;
  localparam int RunTag = 11;

  string name;
  bit live;

  always_comb begin
    case (cpn_tb_pkg::reg_kind)
      DescWaiting:
      live = cpn_reg.u_fetch.state_q == FetchJob && !cpn_reg.u_fetch.job_valid_q && cpn_reg.inflight_q;
      DescTaken: live = cpn_reg.job_valid && cpn_reg.job_ready;
      FifoRecord, FifoPointer: live = cpn_reg.er_level != 0;
      RecordStatus: live = cpn_reg.u_cpl.state_q == RecordWait;
      RecordImage, RecordAddress: live = cpn_reg.u_cpl.state_q == RecordRequest;
      RunTag: live = cpn_reg.inflight_q;
      default: live = 1'b1;
    endcase
  end

  always @(negedge clk) begin
    if (rst_n && cpn_tb_pkg::reg_armed && cpn_tb_pkg::cycle >= cpn_tb_pkg::reg_after && live) begin
      case (cpn_tb_pkg::reg_kind)
        DescWaiting, DescTaken: begin
          cpn_reg.u_fetch.desc_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
          name = "u_fetch.desc_q";
        end
        FetchHead: begin
          case (cpn_tb_pkg::reg_copy)
            0: cpn_reg.u_fetch.g_copy[0].head_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
            1: cpn_reg.u_fetch.g_copy[1].head_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
            default: cpn_reg.u_fetch.g_copy[2].head_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
          endcase
          name = $sformatf("u_fetch.g_copy[%0d].head_q", cpn_tb_pkg::reg_copy);
        end
        RecordTail: begin
          case (cpn_tb_pkg::reg_copy)
            0: cpn_reg.u_cpl.g_copy[0].tail_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
            1: cpn_reg.u_cpl.g_copy[1].tail_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
            default: cpn_reg.u_cpl.g_copy[2].tail_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
          endcase
          name = $sformatf("u_cpl.g_copy[%0d].tail_q", cpn_tb_pkg::reg_copy);
        end
        DringTail: begin
          cpn_reg.dring_tail_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
          name = "dring_tail_q";
        end
        FifoRecord: begin
          cpn_reg.u_efifo.slot_q[cpn_reg.u_efifo.rd_ptr_q][cpn_tb_pkg::reg_bit] ^= 1'b1;
          name = $sformatf("u_efifo.slot_q[%0d]", cpn_reg.u_efifo.rd_ptr_q);
        end
        FifoPointer: begin
          cpn_reg.u_efifo.rd_ptr_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
          name = "u_efifo.rd_ptr_q";
        end
        RecordStatus: begin
          cpn_reg.u_cpl.status_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
          name = "u_cpl.status_q";
        end
        RecordAddress: begin
          case (cpn_tb_pkg::reg_copy)
            0: cpn_reg.u_cpl.g_copy[0].addr_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
            1: cpn_reg.u_cpl.g_copy[1].addr_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
            default: cpn_reg.u_cpl.g_copy[2].addr_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
          endcase
          name = $sformatf("u_cpl.g_copy[%0d].addr_q", cpn_tb_pkg::reg_copy);
        end
        CringBase: begin
          cpn_reg.cring_base_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
          name = "cring_base_q";
        end
        RunTag: begin
          cpn_reg.run_tag_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
          name = "run_tag_q";
        end
        default: begin
          case (cpn_tb_pkg::reg_copy)
            0: cpn_reg.u_cpl.g_image[0].fields_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
            1: cpn_reg.u_cpl.g_image[1].fields_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
            default: cpn_reg.u_cpl.g_image[2].fields_q[cpn_tb_pkg::reg_bit] ^= 1'b1;
          endcase
          name = $sformatf("u_cpl.g_image[%0d].fields_q", cpn_tb_pkg::reg_copy);
        end
      endcase
      cpn_tb_pkg::reg_armed = 0;
      cpn_tb_pkg::reg_flips++;
      cpn_tb_pkg::reg_cycle = cpn_tb_pkg::cycle;
      $display("[%0d] fault: %m flips %s bit %0d", cpn_tb_pkg::cycle, name, cpn_tb_pkg::reg_bit);
    end
  end

endmodule

bind cpn_reg cpn_reg_hook u_fault_hook (
    .clk  (clk),
    .rst_n(rst_n)
);
`endif
