// Path grants and per-path frame streams from qh_tx to qh_link
interface qh_txpath_if;
  import qh_pkg::*;

  // Grant: qh_link picks one path of req_paths that holds fewer than two frames and is open;
  // gnt_path is valid with req_ready. req_flits is the frame length before padding for the path
  // width. A path is open while its stream is idle or in the last flits of its frame. A request
  // is raised only while a path of req_paths is up and then holds until granted, unless none of
  // its paths is up any more. qh_tx then withdraws it, or raises it again with a wider set.
  logic                     req_valid;
  logic                     req_ready;
  logic                     req_vc;
  logic [N_PATHS-1:0]       req_paths;
  logic [FRAME_FLITS_W-1:0] req_flits;
  logic [PATH_W-1:0]        gnt_path;
  logic [N_PATHS-1:0]       path_open;

  // Frame streams, header first and CRC trailer last
  logic [N_PATHS-1:0]              s_valid;
  logic [N_PATHS-1:0]              s_ready;
  logic [N_PATHS-1:0][FLIT_W-1:0]  s_data;
  logic [N_PATHS-1:0]              s_sop;
  logic [N_PATHS-1:0]              s_eop;
  logic [N_PATHS-1:0]              s_vc;

  // Paths that are enabled and initialised
  logic [N_PATHS-1:0]              path_up;

  // Path width log2 of the grouping that grants are made in
  logic [1:0]                      width_log2;

  modport tx(output req_valid, req_vc, req_paths, req_flits, path_open, s_valid, s_data, s_sop,
             s_eop, s_vc, input req_ready, gnt_path, s_ready, path_up, width_log2);
  modport link(input req_valid, req_vc, req_paths, req_flits, path_open, s_valid, s_data, s_sop,
               s_eop, s_vc, output req_ready, gnt_path, s_ready, path_up, width_log2);
endinterface
