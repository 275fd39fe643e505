// the host table and its updater each take only the names they need
/* verilator lint_off UNUSEDPARAM */
package pnj_host_pkg;

  import pnj_pkg::*;

  localparam int unsigned NumWays = 2;
  localparam int unsigned BucketEntries = 2;
  localparam int unsigned StashEntries = 8;
  localparam int unsigned StashIndexWidth = 3;

  // bucket hashes
  localparam int unsigned CrcWidth = 16;
  localparam int unsigned HashDataWidth = 152;
  localparam logic [CrcWidth-1:0] HashSeed = 16'hFFFF;
  localparam logic [CrcWidth-1:0] Way0Poly = 16'h1021;
  localparam logic [CrcWidth-1:0] Way1Poly = 16'h8BB7;

  typedef logic [CrcWidth-1:0] crc_t;

  typedef struct packed {
    logic    valid;
    family_e family;
    vrf_t    vrf;
    addr_t   addr;
    result_t result;
  } host_entry_t;

  // entry 0 in the low bits
  typedef host_entry_t [BucketEntries-1:0] host_bucket_t;

  localparam int unsigned HostEntryWidth = $bits(host_entry_t);
  localparam int unsigned HostBucketWidth = $bits(host_bucket_t);

  // data of a stash read, in the low bits of the return
  typedef struct packed {
    logic [StashEntries-1:0] bad;
    logic [StashEntries-1:0] match;
    logic [StashEntries-1:0] valid;
    host_entry_t             entry;
  } stash_status_t;

  function automatic mem_id_t way_mem(input logic way);
    return MemHostBase + mem_id_t'(way);
  endfunction

  // the upper address bits of an ipv4 key take no part in a host match
  function automatic key_t host_key(input vrf_t vrf, input family_e family, input addr_t addr);
    key_t key;
    key.vrf = vrf;
    key.family = family;
    key.addr = addr;
    if (family == FamIpv4) begin
      key.addr[AddrWidth-1:32] = '0;
    end
    return key;
  endfunction

  // the valid bit and the result are not part of the key
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic key_t entry_key(input host_entry_t entry);
    return '{vrf: entry.vrf, family: entry.family, addr: entry.addr};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [HashDataWidth-1:0] hash_data(input key_t key);
    return {4'b0, key.vrf, 7'b0, key.family, key.addr};
  endfunction

  // (crc * buckets) >> 16; buckets is a constant, so the product is a few shifted adds
  function automatic ptr_t bucket_index(input crc_t crc, input int unsigned buckets);
    return ptr_t'(((CrcWidth + PtrWidth)'(crc) * (CrcWidth + PtrWidth)'(buckets)) >> CrcWidth);
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
