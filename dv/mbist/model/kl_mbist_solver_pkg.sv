// Exhaustive memory repair solver

package kl_mbist_solver_pkg;

  typedef struct {
    int unsigned addr;
    int unsigned col;
  } cell_t;

  typedef struct {
    bit          found;
    int unsigned rows[$];
    int unsigned cols[$];
  } solve_t;

  function automatic void add_cell(ref cell_t cells[$], input int unsigned addr,
                                   input int unsigned col);
    foreach (cells[index]) begin
      if (cells[index].addr == addr && cells[index].col == col) return;
    end
    cells.push_back('{addr: addr, col: col});
  endfunction

  // Failing cells of a set of reads, one mismatch word per read
  function automatic void add_word(ref cell_t cells[$], input int unsigned addr,
                                   input logic [255:0] mismatch, input int unsigned cols);
    for (int unsigned col = 0; col < cols; col++) begin
      if (mismatch[col]) add_cell(cells, addr, col);
    end
  endfunction

  function automatic bit in_list(const ref int unsigned items[$], input int unsigned item);
    foreach (items[index]) if (items[index] == item) return 1'b1;
    return 1'b0;
  endfunction

  // Every failing cell lies in a repaired word or a removed column
  function automatic bit covers(const ref cell_t cells[$], const ref int unsigned rows[$],
                                const ref int unsigned cols[$]);
    foreach (cells[index]) begin
      if (!in_list(rows, cells[index].addr) && !in_list(cols, cells[index].col)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Checker of a given repair against the geometry and the cells
  function automatic bit repair_valid(const ref cell_t cells[$], const ref int unsigned rows[$],
                                      const ref int unsigned cols[$], input int unsigned spare_rows,
                                      input int unsigned spare_ios, input int unsigned columns);
    if (rows.size() > spare_rows || cols.size() != spare_ios) return 1'b0;
    foreach (cols[index]) begin
      if (cols[index] >= columns) return 1'b0;
      for (int later = index + 1; later < cols.size(); later++) begin
        if (cols[later] == cols[index]) return 1'b0;
      end
    end
    return covers(cells, rows, cols);
  endfunction

  // Step through the k-subsets of n items in lexicographic order
  function automatic bit next_subset(ref int unsigned picks[$], input int unsigned items);
    int position = picks.size() - 1;
    while (position >= 0 && picks[position] == items - picks.size() + position) position--;
    if (position < 0) return 1'b0;
    picks[position]++;
    for (int later = position + 1; later < picks.size(); later++) begin
      picks[later] = picks[later-1] + 1;
    end
    return 1'b1;
  endfunction

  function automatic void first_subset(ref int unsigned picks[$], input int unsigned size);
    picks.delete();
    for (int unsigned item = 0; item < size; item++) picks.push_back(item);
  endfunction

  // Try every set of at most R failing words with every set of at most C
  // failing columns, padded with the lowest other columns up to exactly C
  function automatic solve_t solve_repair(const ref cell_t cells[$], input int unsigned spare_rows,
                                          input int unsigned spare_ios, input int unsigned columns);
    solve_t result;
    int unsigned words[$];
    int unsigned failing_cols[$];
    int unsigned row_picks[$];
    int unsigned col_picks[$];
    result.found = 1'b0;

    foreach (cells[index]) begin
      if (!in_list(words, cells[index].addr)) words.push_back(cells[index].addr);
      if (!in_list(failing_cols, cells[index].col)) failing_cols.push_back(cells[index].col);
    end

    for (int unsigned row_count = 0; row_count <= spare_rows; row_count++) begin
      if (row_count > words.size()) break;
      first_subset(row_picks, row_count);
      do begin
        for (int unsigned col_count = 0; col_count <= spare_ios; col_count++) begin
          if (col_count > failing_cols.size()) break;
          first_subset(col_picks, col_count);
          do begin
            int unsigned rows[$];
            int unsigned cols[$];
            foreach (row_picks[slot]) rows.push_back(words[row_picks[slot]]);
            foreach (col_picks[slot]) cols.push_back(failing_cols[col_picks[slot]]);
            for (int unsigned col = 0; col < columns && cols.size() < spare_ios; col++) begin
              if (!in_list(cols, col)) cols.push_back(col);
            end
            if (cols.size() == spare_ios && covers(cells, rows, cols)) begin
              result.found = 1'b1;
              result.rows  = rows;
              result.cols  = cols;
              return result;
            end
          end while (next_subset(
              col_picks, failing_cols.size()
          ));
        end
      end while (next_subset(
          row_picks, words.size()
      ));
    end
    return result;
  endfunction

endpackage
