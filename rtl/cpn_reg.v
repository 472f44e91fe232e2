// Register file, field contexts, descriptor ring fetch and completion ring.
module cpn_reg (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite subordinate
    input  wire        s_awvalid,
    output wire        s_awready,
    input  wire [11:0] s_awaddr,
    input  wire [ 2:0] s_awprot,
    input  wire        s_wvalid,
    output wire        s_wready,
    input  wire [31:0] s_wdata,
    input  wire [ 3:0] s_wstrb,
    output wire        s_bvalid,
    input  wire        s_bready,
    output wire [ 1:0] s_bresp,
    input  wire        s_arvalid,
    output wire        s_arready,
    input  wire [11:0] s_araddr,
    input  wire [ 2:0] s_arprot,
    output wire        s_rvalid,
    input  wire        s_rready,
    output wire [31:0] s_rdata,
    output wire [ 1:0] s_rresp,

    // interrupts
    output wire irq_done,
    output wire irq_error,

    // engine control
    output wire       ctrl_abort,   // one-cycle request
    output wire       eng_halt,     // stop taking new work
    output wire       eng_clear,    // synchronous clear of engine state
    input  wire       eng_idle,     // no job and no burst outstanding
    output wire [3:0] retry_limit,

    // descriptor fetch, through cpn_rd
    output wire         df_req_valid,
    input  wire         df_req_ready,
    output wire [ 47:0] df_req_addr,
    input  wire         df_rsp_valid,
    input  wire         df_rsp_last,
    input  wire         df_rsp_err,
    input  wire [511:0] df_rsp_data,

    // validated job with its context snapshot, to cpn_seq
    output wire          job_valid,
    input  wire          job_ready,
    output wire [1023:0] job_desc,
    output wire [  31:0] job_index,
    output wire [ 255:0] job_p,
    output wire [ 256:0] job_mu,
    output wire [   8:0] job_k,

    // job end, from cpn_seq
    input  wire        end_valid,
    output wire        end_ready,
    input  wire [ 7:0] end_status,
    input  wire [15:0] end_flags,
    input  wire [31:0] end_retries,
    input  wire [31:0] end_corrected,
    input  wire [31:0] end_fail_tile,

    // completion record, through cpn_wr
    output wire         cw_req_valid,
    input  wire         cw_req_ready,
    output wire [ 47:0] cw_req_addr,
    output wire [511:0] cw_req_data,
    input  wire         cw_rsp_valid,
    input  wire         cw_rsp_err,

    // error records and event counts
    input wire         er_valid,
    input wire [127:0] er_record,
    input wire         cnt_corrected,
    input wire         cnt_retry
);

endmodule
