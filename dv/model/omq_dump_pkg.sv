// ============================================================================
// omq_dump_pkg.sv : FILTER, GROUPBY and SORT job dumps for NumPy
// ============================================================================

package omq_dump_pkg;

  import omq_ref_pkg::*;

  function automatic void omq_dump_file(input string path, ref omq_mem_t mem,
                                        input longint unsigned addr,
                                        input longint unsigned bytes);
    byte unsigned buffer[];
    int           fd;
    fd = $fopen(path, "wb");
    if (fd == 0) $fatal(1, "omq_dump: cannot open %s", path);
    omq_mem_read_bytes(mem, addr, bytes, buffer);
    for (longint unsigned i = 0; i < bytes; i++) $fwrite(fd, "%c", buffer[i]);
    $fclose(fd);
  endfunction

  function automatic string omq_dump_hex(input longint unsigned value);
    return $sformatf("\"0x%016h\"", value);
  endfunction

  // Predicate and column list shared by both job kinds
  function automatic string omq_dump_common(input omq_desc_t desc, input omq_job_t job,
                                            input int unsigned ring);
    string text;
    text = $sformatf("{\n  \"opcode\": %0d,\n  \"rows\": %0d,\n  \"capacity\": %0d,\n",
                     desc.opcode, desc.rows_a, job.capacity);
    text = {text, $sformatf("  \"ring\": %0d,\n  \"user_tag\": %s,\n", ring,
                            omq_dump_hex(desc.user_tag))};
    text = {text, $sformatf("  \"nleaves\": %0d,\n  \"root\": %0d,\n", job.nleaves, job.root)};
    text = {text, "  \"columns\": ["};
    for (int c = 0; c < job.ncols; c++)
      text = {text, $sformatf("%s\n    {\"type\": %0d, \"nullable\": %0d, \"project\": 0}",
                              c == 0 ? "" : ",", omq_ref_type(job, c), omq_ref_nullable(job, c))};
    text = {text, "\n  ],\n  \"leaves\": ["};
    for (int l = 0; l < job.nleaves; l++)
      text = {text, $sformatf("%s\n    {\"column\": %0d, \"oper\": %0d, \"const_a\": %s, \"const_b\": %s}",
                              l == 0 ? "" : ",", job.leaf_col[l], job.leaf_op[l],
                              omq_dump_hex(job.const_a[l]), omq_dump_hex(job.const_b[l]))};
    text = {text, "\n  ],\n  \"nodes\": ["};
    for (int i = 0; i < job.nnodes; i++)
      text = {text, $sformatf("%s\n    {\"op\": %0d, \"left\": %0d, \"right\": %0d}",
                              i == 0 ? "" : ",", job.node_op[i] & 8'h1, job.node_left[i],
                              job.node_right[i])};
    text = {text, $sformatf("\n  ],\n  \"pattern_length\": %0d,\n  \"pattern\": \"", job.pat_len)};
    for (int i = 0; i < 64; i++) text = {text, $sformatf("%02h", job.pat[i])};
    text = {text, "\",\n  \"pattern_class\": ["};
    for (int i = 0; i < 64; i++)
      text = {text, $sformatf("%s%0d", i == 0 ? "" : ", ", job.pat_class[i])};
    text = {text, "],\n"};
    return text;
  endfunction

  function automatic void omq_dump_text(input string path, input string text);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "omq_dump: cannot open %s", path);
    $fwrite(fd, "%s", text);
    $fclose(fd);
  endfunction

  // Input columns, with string offsets and bytes of STRING columns
  function automatic void omq_dump_columns(input string dir, ref omq_mem_t mem_in,
                                           input omq_job_t job, input longint unsigned rows);
    for (int c = 0; c < job.ncols; c++) begin
      byte unsigned    t = omq_ref_type(job, c);
      longint unsigned n = t == OMQ_TYPE_STRING ? rows + 1 : rows;
      omq_dump_file($sformatf("%s/col%0d.bin", dir, c), mem_in, job.values[c],
                    n * omq_ref_width(t));
      if (omq_ref_nullable(job, c))
        omq_dump_file($sformatf("%s/col%0d_nulls.bin", dir, c), mem_in, job.nulls[c],
                      (rows + 7) / 8);
      if (t == OMQ_TYPE_STRING) begin
        longint unsigned offsets[];
        longint unsigned high = 0;
        omq_mem_read_values(mem_in, job.values[c], rows + 1, 4, offsets);
        foreach (offsets[r]) if (offsets[r] > high) high = offsets[r];
        omq_dump_file($sformatf("%s/col%0d_strings.bin", dir, c), mem_in, job.out_values[c],
                      high);
      end
    end
  endfunction

  // GROUPBY inputs, the output region before and after the job and the
  // completion record
  function automatic bit omq_dump_groupby(input string dir, ref omq_mem_t mem_in,
                                          ref omq_mem_t mem_out, input omq_desc_t desc,
                                          input omq_job_t job, input int unsigned ring,
                                          input int unsigned index,
                                          input longint unsigned cmpl_addr,
                                          input int unsigned caps = 0);
    longint unsigned rows    = desc.rows_a;
    longint unsigned records = job.capacity < rows ? job.capacity : rows;
    int unsigned     naggs   = job.oper[OMQ_OPER_NAGGS];
    string           text;
    void'($system({"mkdir -p ", dir}));
    text = omq_dump_common(desc, job, ring);
    text = {text, $sformatf("  \"keys\": %0d,\n  \"max_groups\": %0d,\n",
                            job.oper[OMQ_OPER_KEYS], OMQ_MAX_GROUPS)};
    text = {text, $sformatf("  \"partition\": %0d,\n  \"scratch_addr\": %s,\n",
                            caps[OMQ_CAPS_PARTITION], omq_dump_hex(desc.scratch_addr))};
    text = {text, $sformatf("  \"scratch_size\": %s,\n  \"aggs\": [",
                            omq_dump_hex(desc.scratch_size))};
    for (int a = 0; a < naggs; a++)
      text = {text, $sformatf("%s\n    {\"func\": %0d, \"column\": %0d}", a == 0 ? "" : ",",
                              omq_ref_agg_func(job, a), omq_ref_agg_col(job, a))};
    text = {text, "\n  ]\n}\n"};
    omq_dump_text({dir, "/job.json"}, text);
    omq_dump_columns(dir, mem_in, job, rows);
    omq_dump_file({dir, "/out_grp.bin"}, mem_out, job.out_addr, OMQ_GROUP_REC_BYTES * records);
    omq_dump_file({dir, "/pre_grp.bin"}, mem_in, job.out_addr, OMQ_GROUP_REC_BYTES * records);
    omq_dump_file({dir, "/record.bin"}, mem_out, cmpl_addr + longint'(index) * OMQ_CMPL_BYTES,
                  OMQ_CMPL_BYTES);
    return 1'b1;
  endfunction

  // SORT inputs, the output region before and after the job and the
  // completion record
  function automatic bit omq_dump_sort(input string dir, ref omq_mem_t mem_in,
                                       ref omq_mem_t mem_out, input omq_desc_t desc,
                                       input omq_job_t job, input int unsigned ring,
                                       input int unsigned index,
                                       input longint unsigned cmpl_addr);
    longint unsigned rows    = desc.rows_a;
    longint unsigned records = job.capacity < rows ? job.capacity : rows;
    int unsigned     keys    = job.oper[OMQ_OPER_KEYS];
    string           text;
    void'($system({"mkdir -p ", dir}));
    text = omq_dump_common(desc, job, ring);
    text = {text, $sformatf("  \"topn\": %0d,\n  \"keys\": [", omq_ref_sort_topn(job))};
    for (int k = 0; k < keys; k++)
      text = {text, $sformatf("%s\n    {\"column\": %0d, \"descending\": %0d, \"nulls_first\": %0d}",
                              k == 0 ? "" : ",", omq_ref_sort_col(job, k),
                              omq_ref_sort_descending(job, k), omq_ref_sort_nulls_first(job, k))};
    text = {text, "\n  ]\n}\n"};
    omq_dump_text({dir, "/job.json"}, text);
    omq_dump_columns(dir, mem_in, job, rows);
    omq_dump_file({dir, "/out_ids.bin"}, mem_out, job.out_addr, 4 * records);
    omq_dump_file({dir, "/pre_ids.bin"}, mem_in, job.out_addr, 4 * records);
    omq_dump_file({dir, "/record.bin"}, mem_out, cmpl_addr + longint'(index) * OMQ_CMPL_BYTES,
                  OMQ_CMPL_BYTES);
    return 1'b1;
  endfunction

  // Writes the decoded inputs of a FILTER job from mem_in and the output
  // regions and completion record from mem_out into dir. Returns 0 without
  // writing when the job is not a FILTER job that passes the checks made
  // before a job starts under CAPS caps. GROUPBY and SORT jobs are dumped
  // by omq_dump_groupby and omq_dump_sort.
  function automatic bit omq_dump_job(input string dir, ref omq_mem_t mem_in,
                                      ref omq_mem_t mem_out, input longint unsigned desc_addr,
                                      input int unsigned ring, input int unsigned index,
                                      input longint unsigned cmpl_addr,
                                      input int unsigned caps);
    omq_desc_t       desc;
    omq_job_t        job;
    longint unsigned rows;
    longint unsigned records;
    string           text;
    int              fd;

    omq_ref_load(mem_in, desc_addr, desc, job);
    if (desc.opcode == OMQ_OP_GROUPBY && omq_ref_check(desc, job, caps) == OMQ_ST_OK)
      return omq_dump_groupby(dir, mem_in, mem_out, desc, job, ring, index, cmpl_addr, caps);
    if (desc.opcode == OMQ_OP_SORT && omq_ref_check(desc, job, caps) == OMQ_ST_OK)
      return omq_dump_sort(dir, mem_in, mem_out, desc, job, ring, index, cmpl_addr);
    if (desc.opcode != OMQ_OP_FILTER || omq_ref_check(desc, job, caps) != OMQ_ST_OK) return 1'b0;
    rows    = desc.rows_a;
    records = job.capacity < rows ? job.capacity : rows;
    void'($system({"mkdir -p ", dir}));

    // Job description
    text = $sformatf("{\n  \"rows\": %0d,\n  \"capacity\": %0d,\n  \"ring\": %0d,\n", rows,
                     job.capacity, ring);
    text = {text, $sformatf("  \"user_tag\": %s,\n  \"nleaves\": %0d,\n  \"root\": %0d,\n",
                            omq_dump_hex(desc.user_tag), job.nleaves, job.root)};
    text = {text, "  \"columns\": ["};
    for (int c = 0; c < job.ncols; c++)
      text = {text, $sformatf("%s\n    {\"type\": %0d, \"nullable\": %0d, \"project\": %0d}",
                              c == 0 ? "" : ",", omq_ref_type(job, c),
                              omq_ref_nullable(job, c), omq_ref_project(job, c))};
    text = {text, "\n  ],\n  \"leaves\": ["};
    for (int l = 0; l < job.nleaves; l++)
      text = {text, $sformatf("%s\n    {\"column\": %0d, \"oper\": %0d, \"const_a\": %s, \"const_b\": %s}",
                              l == 0 ? "" : ",", job.leaf_col[l], job.leaf_op[l],
                              omq_dump_hex(job.const_a[l]), omq_dump_hex(job.const_b[l]))};
    text = {text, "\n  ],\n  \"nodes\": ["};
    for (int i = 0; i < job.nnodes; i++)
      text = {text, $sformatf("%s\n    {\"op\": %0d, \"left\": %0d, \"right\": %0d}",
                              i == 0 ? "" : ",", job.node_op[i] & 8'h1, job.node_left[i],
                              job.node_right[i])};
    text = {text, $sformatf("\n  ],\n  \"pattern_length\": %0d,\n  \"pattern\": \"", job.pat_len)};
    for (int i = 0; i < 64; i++) text = {text, $sformatf("%02h", job.pat[i])};
    text = {text, "\",\n  \"pattern_class\": ["};
    for (int i = 0; i < 64; i++)
      text = {text, $sformatf("%s%0d", i == 0 ? "" : ", ", job.pat_class[i])};
    text = {text, "]\n}\n"};
    fd = $fopen({dir, "/job.json"}, "w");
    if (fd == 0) $fatal(1, "omq_dump: cannot open %s/job.json", dir);
    $fwrite(fd, "%s", text);
    $fclose(fd);

    // Inputs
    omq_dump_columns(dir, mem_in, job, rows);

    // Outputs with the same regions before the job
    omq_dump_file({dir, "/out_sel.bin"}, mem_out, job.out_addr, 4 * records);
    omq_dump_file({dir, "/pre_sel.bin"}, mem_in, job.out_addr, 4 * records);
    for (int c = 0; c < job.ncols; c++) begin
      int unsigned width = omq_ref_width(omq_ref_type(job, c));
      if (!omq_ref_project(job, c)) continue;
      omq_dump_file($sformatf("%s/out_val%0d.bin", dir, c), mem_out, job.out_values[c],
                    width * records);
      omq_dump_file($sformatf("%s/pre_val%0d.bin", dir, c), mem_in, job.out_values[c],
                    width * records);
      if (!omq_ref_nullable(job, c)) continue;
      omq_dump_file($sformatf("%s/out_nul%0d.bin", dir, c), mem_out, job.out_nulls[c],
                    (records + 7) / 8);
      omq_dump_file($sformatf("%s/pre_nul%0d.bin", dir, c), mem_in, job.out_nulls[c],
                    (records + 7) / 8);
    end
    omq_dump_file({dir, "/record.bin"}, mem_out, cmpl_addr + longint'(index) * OMQ_CMPL_BYTES,
                  OMQ_CMPL_BYTES);
    return 1'b1;
  endfunction

endpackage
