/* Rotated distance-11 lattice built from the corner rules of the decoding specification */
#include "ufd_model_int.h"

static struct ufd_lattice lattice;
static int lattice_built;

static int corner_basis(int row, int column) {
  return ((row + column) & 1) ? UFD_BASIS_Z : UFD_BASIS_X;
}

static int corner_is_stabilizer(int row, int column) {
  int interior_row = row >= 1 && row <= UFD_SIDE - 1;
  int interior_column = column >= 1 && column <= UFD_SIDE - 1;

  if (row < 0 || row > UFD_SIDE || column < 0 || column > UFD_SIDE) {
    return 0;
  }
  if (interior_row && interior_column) {
    return 1;
  }
  if ((row == 0 || row == UFD_SIDE) && interior_column) {
    return corner_basis(row, column) == UFD_BASIS_X;
  }
  if ((column == 0 || column == UFD_SIDE) && interior_row) {
    return corner_basis(row, column) == UFD_BASIS_Z;
  }
  return 0;
}

static void build_lattice(void) {
  static const int qubit_row[4] = {-1, -1, 0, 0};
  static const int qubit_column[4] = {-1, 0, -1, 0};
  static const int far_row[4] = {-1, -1, 1, 1};
  static const int far_column[4] = {-1, 1, -1, 1};
  int count[2] = {0, 0};

  /* number stabilizers row-major per basis */
  for (int row = 0; row <= UFD_SIDE; row++) {
    for (int column = 0; column <= UFD_SIDE; column++) {
      lattice.detector_at[0][row][column] = -1;
      lattice.detector_at[1][row][column] = -1;
      if (corner_is_stabilizer(row, column)) {
        int basis = corner_basis(row, column);
        int detector = count[basis]++;
        lattice.detector_at[basis][row][column] = (int8_t)detector;
        lattice.row[basis][detector] = (int8_t)row;
        lattice.column[basis][detector] = (int8_t)column;
      }
    }
  }

  /* spatial edges */
  for (int basis = 0; basis < 2; basis++) {
    for (int detector = 0; detector < UFD_DETECTORS; detector++) {
      int row = lattice.row[basis][detector];
      int column = lattice.column[basis][detector];
      for (int corner = 0; corner < 4; corner++) {
        int qrow = row + qubit_row[corner];
        int qcolumn = column + qubit_column[corner];
        int frow = row + far_row[corner];
        int fcolumn = column + far_column[corner];
        if (qrow < 0 || qrow >= UFD_SIDE || qcolumn < 0 || qcolumn >= UFD_SIDE) {
          lattice.neighbor[basis][detector][corner] = UFD_NEIGHBOR_NONE;
          lattice.qubit[basis][detector][corner] = -1;
          continue;
        }
        lattice.qubit[basis][detector][corner] = (int8_t)(UFD_SIDE * qrow + qcolumn);
        if (corner_is_stabilizer(frow, fcolumn) && corner_basis(frow, fcolumn) == basis) {
          lattice.neighbor[basis][detector][corner] = lattice.detector_at[basis][frow][fcolumn];
        } else {
          lattice.neighbor[basis][detector][corner] = UFD_NEIGHBOR_BOUNDARY;
        }
      }
    }
  }

  /* logical supports: column 0 for X, row 0 for Z */
  for (int qubit = 0; qubit < UFD_QUBITS; qubit++) {
    lattice.logical[UFD_BASIS_X][qubit] = (uint8_t)(qubit % UFD_SIDE == 0);
    lattice.logical[UFD_BASIS_Z][qubit] = (uint8_t)(qubit < UFD_SIDE);
  }
  lattice_built = 1;
}

const struct ufd_lattice *ufd_lattice(void) {
  if (!lattice_built) {
    build_lattice();
  }
  return &lattice;
}

int ufd_opposite_dir(int dir) {
  switch (dir) {
    case UFD_DIR_NW:
      return UFD_DIR_SE;
    case UFD_DIR_NE:
      return UFD_DIR_SW;
    case UFD_DIR_SW:
      return UFD_DIR_NE;
    case UFD_DIR_SE:
      return UFD_DIR_NW;
    case UFD_DIR_DOWN:
      return UFD_DIR_UP;
    case UFD_DIR_UP:
      return UFD_DIR_DOWN;
    default:
      return UFD_DIR_NONE;
  }
}
