package flt_pcap_pkg;
  import flt_frame_pkg::*;

  // Classic pcap with nanosecond timestamps and the Ethernet link type. Records
  // keep the FCS, and the link-type word says so: bit 26 marks the FCS length
  // as present and bits 31:28 give it in 16-bit words.
  localparam logic [31:0] PcapMagicNano = 32'hA1B2_3C4D;
  localparam logic [31:0] PcapLinkEthernetFcs = 32'h2400_0001;
  localparam int unsigned PcapSnapLength = 65535;

  class pcap_writer;
    string       path;
    int          file;
    int unsigned records;
    real         clock_mhz;

    // Opens path for writing ("wb") and writes the file header
    function new(string path, real clock_mhz = 533.0);
      this.path = path;
      this.clock_mhz = clock_mhz;
      this.records = 0;
      this.file = $fopen(path, "wb");
      if (file == 0) begin
        $display("%%Error: pcap: cannot open %s", path);
        return;
      end
      put32(PcapMagicNano);
      put16(16'd2);
      put16(16'd4);
      put32(32'd0);
      put32(32'd0);
      put32(PcapSnapLength);
      put32(PcapLinkEthernetFcs);
    endfunction

    protected function void put32(logic [31:0] value);
      $fwrite(file, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
    endfunction

    protected function void put16(logic [15:0] value);
      $fwrite(file, "%c%c", value[7:0], value[15:8]);
    endfunction

    function bit is_open();  // the file opened
      return file != 0;
    endfunction

    // One record: the frame with its FCS, stamped with the cycle it ended in
    function void write(const ref bytes_t frame, input longint unsigned cycle);
      longint unsigned nanoseconds;
      if (file == 0) return;
      nanoseconds = longint'(real'(cycle) * 1000.0 / clock_mhz);
      put32(32'(nanoseconds / 1_000_000_000));
      put32(32'(nanoseconds % 1_000_000_000));
      put32(frame.size());
      put32(frame.size());
      foreach (frame[i]) $fwrite(file, "%c", frame[i]);
      records++;
    endfunction

    function void close();  // flushes and closes the file
      if (file != 0) $fclose(file);
      file = 0;
    endfunction
  endclass

endpackage
