// Lattice geometry of the peel bench, built from the corner coordinates
package peel_tb_pkg;

  localparam int SIDE = 11;
  localparam int DETECTORS = 60;
  localparam int QUBITS = 121;
  localparam int STRIDE = 64;
  localparam int BOUNDARY = 22 * STRIDE;
  localparam int LAST_COMMIT_LAYER = 10;
  localparam int NO_DETECTOR = -1;
  localparam int TO_BOUNDARY = -2;

  localparam int DIR_NONE = 0;
  localparam int DIR_NW = 1;
  localparam int DIR_NE = 2;
  localparam int DIR_SW = 3;
  localparam int DIR_SE = 4;
  localparam int DIR_DOWN = 5;
  localparam int DIR_UP = 6;

  function automatic int opposite(int dir);
    case (dir)
      DIR_NW:   return DIR_SE;
      DIR_NE:   return DIR_SW;
      DIR_SW:   return DIR_NE;
      DIR_SE:   return DIR_NW;
      DIR_DOWN: return DIR_UP;
      DIR_UP:   return DIR_DOWN;
      default:  return DIR_NONE;
    endcase
  endfunction

  class lattice;
    int corner_row[2][DETECTORS];
    int corner_column[2][DETECTORS];
    int detector_at[2][SIDE+1][SIDE+1];

    function new();
      for (int basis = 0; basis < 2; basis++) begin
        int count = 0;
        for (int a = 0; a <= SIDE; a++) begin
          for (int b = 0; b <= SIDE; b++) begin
            detector_at[basis][a][b] = NO_DETECTOR;
            if (is_stabilizer(basis, a, b)) begin
              corner_row[basis][count] = a;
              corner_column[basis][count] = b;
              detector_at[basis][a][b] = count;
              count++;
            end
          end
        end
        if (count != DETECTORS) begin
          $fatal(1, "lattice: basis %0d has %0d stabilizers", basis, count);
        end
      end
    endfunction

    // X corners have a + b even. Weight-2 X corners sit on the top and bottom rows, Z on the sides.
    static function bit is_stabilizer(int basis, int a, int b);
      bit x_type = ((a + b) % 2) == 0;
      if ((basis == 0) != x_type) return 0;
      if (a >= 1 && a <= SIDE - 1 && b >= 1 && b <= SIDE - 1) return 1;
      if (basis == 0) return (a == 0 || a == SIDE) && b >= 1 && b <= SIDE - 1;
      return (b == 0 || b == SIDE) && a >= 1 && a <= SIDE - 1;
    endfunction

    // Qubit through which a spatial direction leaves, or -1
    function int qubit(int basis, int det, int dir);
      int row = corner_row[basis][det] - ((dir == DIR_NW || dir == DIR_NE) ? 1 : 0);
      int column = corner_column[basis][det] - ((dir == DIR_NW || dir == DIR_SW) ? 1 : 0);
      if (dir < DIR_NW || dir > DIR_SE) return -1;
      if (row < 0 || row >= SIDE || column < 0 || column >= SIDE) return -1;
      return row * SIDE + column;
    endfunction

    // Detector diagonally across the qubit, TO_BOUNDARY, or NO_DETECTOR when no qubit
    function int neighbor(int basis, int det, int dir);
      int a = corner_row[basis][det] + ((dir == DIR_NW || dir == DIR_NE) ? -1 : 1);
      int b = corner_column[basis][det] + ((dir == DIR_NW || dir == DIR_SW) ? -1 : 1);
      if (qubit(basis, det, dir) < 0) return NO_DETECTOR;
      if (a < 0 || a > SIDE || b < 0 || b > SIDE) return TO_BOUNDARY;
      if (detector_at[basis][a][b] == NO_DETECTOR) return TO_BOUNDARY;
      return detector_at[basis][a][b];
    endfunction

    function bit on_logical(int basis, int q);
      return (basis == 0) ? ((q % SIDE) == 0) : (q < SIDE);
    endfunction

    // Far end of edge (v, d) in packed form, BOUNDARY for B, -1 when the edge does not exist
    function int far_end(int basis, int layers, bit open_top, int vertex, int dir);
      int layer = vertex / STRIDE;
      int det = vertex % STRIDE;
      int across;
      case (dir)
        DIR_NW, DIR_NE, DIR_SW, DIR_SE: begin
          across = neighbor(basis, det, dir);
          if (across == NO_DETECTOR) return -1;
          if (across == TO_BOUNDARY) return BOUNDARY;
          return layer * STRIDE + across;
        end
        DIR_DOWN: return (layer == 0) ? -1 : vertex - STRIDE;
        DIR_UP: begin
          if (layer + 1 < layers) return vertex + STRIDE;
          return open_top ? BOUNDARY : -1;
        end
        default:  return -1;
      endcase
    endfunction

    // Each edge is named from its lower-numbered end, and never from B
    function int edge_key(int basis, int layers, bit open_top, int vertex, int dir);
      int other = far_end(basis, layers, open_top, vertex, dir);
      if (other < 0) return -1;
      if (other != BOUNDARY && other < vertex) return other * 8 + opposite(dir);
      return vertex * 8 + dir;
    endfunction
  endclass

endpackage
