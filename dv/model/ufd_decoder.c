/* Union-Find growth, drains and leaf peeling for one basis over a graph of any height */
#include <stdlib.h>
#include <string.h>

#include "ufd_model_int.h"

#define RADIUS_MAX 3

int ufd_effective_weight(int field) {
  field &= 3;
  return field == 0 ? 1 : field;
}

void ufd_params_from_cfg(struct ufd_decode_params *params, const struct ufd_cfg *cfg) {
  params->weight[UFD_CLASS_SPACE] = ufd_effective_weight(cfg->weight_space);
  params->weight[UFD_CLASS_TIME] = ufd_effective_weight(cfg->weight_time);
  params->weight[UFD_CLASS_BOUND] = ufd_effective_weight(cfg->weight_bound);
  params->predecoder = cfg->predecoder_en & 1;
}

int ufd_far_end(const struct ufd_decode_params *params, int boundary, int vertex, int dir,
                int *edge_class) {
  const struct ufd_lattice *graph = ufd_lattice();
  int layer = vertex / UFD_LAYER_STRIDE;
  int detector = vertex % UFD_LAYER_STRIDE;
  int neighbor;

  switch (dir) {
    case UFD_DIR_NW:
    case UFD_DIR_NE:
    case UFD_DIR_SW:
    case UFD_DIR_SE:
      neighbor = graph->neighbor[params->basis][detector][dir - UFD_DIR_NW];
      if (neighbor == UFD_NEIGHBOR_NONE) {
        return -1;
      }
      if (neighbor == UFD_NEIGHBOR_BOUNDARY) {
        *edge_class = UFD_CLASS_BOUND;
        return boundary;
      }
      *edge_class = UFD_CLASS_SPACE;
      return layer * UFD_LAYER_STRIDE + neighbor;
    case UFD_DIR_DOWN:
      if (layer == 0) {
        return -1;
      }
      *edge_class = UFD_CLASS_TIME;
      return vertex - UFD_LAYER_STRIDE;
    case UFD_DIR_UP:
      *edge_class = UFD_CLASS_TIME;
      if (layer + 1 < params->layers) {
        return vertex + UFD_LAYER_STRIDE;
      }
      return params->open_top ? boundary : -1;
    default:
      return -1;
  }
}

void ufd_decoder_free(struct ufd_decoder *decoder) {
  free(decoder->defect);
  free(decoder->member);
  free(decoder->radius);
  free(decoder->parity);
  free(decoder->holds_boundary);
  free(decoder->rank);
  free(decoder->parent);
  free(decoder->growing);
  free(decoder->queue);
  free(decoder->forest);
  free(decoder->adjacency_start);
  free(decoder->adjacency);
  free(decoder->order);
  free(decoder->tree_edge);
  free(decoder->visited);
  free(decoder->odd);
  free(decoder->correction_dirs);
  free(decoder->correction);
  free(decoder->trace);
  memset(decoder, 0, sizeof(*decoder));
}

static void *allocate(size_t count, size_t size) {
  void *block = calloc(count, size);
  if (block == NULL) {
    abort();
  }
  return block;
}

/* Arrays are sized once per graph height and reused, so decodes never allocate */
static void reserve(struct ufd_decoder *decoder, int slots, int queue_slots, int trace_slots) {
  if (decoder->allocated < slots) {
    size_t count = (size_t)slots;

    free(decoder->defect);
    free(decoder->member);
    free(decoder->radius);
    free(decoder->parity);
    free(decoder->holds_boundary);
    free(decoder->rank);
    free(decoder->parent);
    free(decoder->growing);
    free(decoder->forest);
    free(decoder->adjacency_start);
    free(decoder->adjacency);
    free(decoder->order);
    free(decoder->tree_edge);
    free(decoder->visited);
    free(decoder->odd);
    free(decoder->correction_dirs);
    free(decoder->correction);

    decoder->defect = allocate(count, 1);
    decoder->member = allocate(count, 1);
    decoder->radius = allocate(count, 1);
    decoder->parity = allocate(count, 1);
    decoder->holds_boundary = allocate(count, 1);
    decoder->rank = allocate(count, 1);
    decoder->parent = allocate(count, sizeof(int32_t));
    decoder->growing = allocate(count, sizeof(int32_t));
    decoder->forest = allocate(count, sizeof(struct ufd_edge_ref));
    decoder->adjacency_start = allocate(count + 1, sizeof(int32_t));
    decoder->adjacency = allocate(2 * count, sizeof(int32_t));
    decoder->order = allocate(count, sizeof(int32_t));
    decoder->tree_edge = allocate(count, sizeof(int32_t));
    decoder->visited = allocate(count, 1);
    decoder->odd = allocate(count, 1);
    decoder->correction_dirs = allocate(count, 1);
    decoder->correction = allocate(count, sizeof(struct ufd_edge_ref));
    decoder->allocated = slots;
  }
  if (decoder->queue_allocated < queue_slots) {
    free(decoder->queue);
    decoder->queue = allocate((size_t)queue_slots, sizeof(struct ufd_edge_ref));
    decoder->queue_allocated = queue_slots;
  }
  if (decoder->trace_allocated < trace_slots) {
    free(decoder->trace);
    decoder->trace = allocate((size_t)trace_slots, sizeof(struct ufd_trace_event));
    decoder->trace_allocated = trace_slots;
  }
}

static void record(struct ufd_decoder *decoder, int kind, int vertex, int dir, int arg) {
  struct ufd_trace_event *event;

  if (!decoder->params.record_trace) {
    return;
  }
  if (decoder->trace_count >= decoder->trace_allocated) {
    decoder->trace_overrun = 1;
    return;
  }
  event = &decoder->trace[decoder->trace_count++];
  event->kind = kind;
  event->vertex = vertex;
  event->dir = dir;
  event->arg = arg;
}

static int find_root(struct ufd_decoder *decoder, int vertex) {
  int32_t *parent = decoder->parent;

  while (parent[vertex] != vertex) {
    parent[vertex] = parent[parent[vertex]];
    vertex = parent[vertex];
  }
  return vertex;
}

static int is_active(const struct ufd_decoder *decoder, int root) {
  return decoder->parity[root] && !decoder->holds_boundary[root];
}

static int far_end(const struct ufd_decoder *decoder, int vertex, int dir, int *edge_class) {
  return ufd_far_end(&decoder->params, decoder->boundary, vertex, dir, edge_class);
}

/* Returns 0 when the queue was full, which aborts the basis */
static int push_fusion(struct ufd_decoder *decoder, int kind, int vertex, int dir) {
  int limit = decoder->params.queue_limit ? decoder->params.queue_limit : decoder->queue_allocated;

  if (decoder->queue_count >= limit) {
    decoder->abort_reason = UFD_ABORT_OVERFLOW;
    record(decoder, UFD_TRACE_ABORT, 0, 0, UFD_ABORT_OVERFLOW);
    return 0;
  }
  decoder->queue[decoder->queue_count].vertex = vertex;
  decoder->queue[decoder->queue_count].dir = dir;
  decoder->queue_count++;
  record(decoder, kind, vertex, dir, 0);
  return 1;
}

static void drain(struct ufd_decoder *decoder) {
  for (int index = 0; index < decoder->queue_count; index++) {
    int vertex = decoder->queue[index].vertex;
    int dir = decoder->queue[index].dir;
    int edge_class;
    int far = far_end(decoder, vertex, dir, &edge_class);
    int near_root = find_root(decoder, vertex);
    int far_root = find_root(decoder, far);
    int flags;
    int before;
    int root;
    int child;

    if (near_root == far_root) {
      record(decoder, UFD_TRACE_DROP, vertex, dir, 0);
      continue;
    }
    flags = (decoder->parity[near_root] << 3) | (decoder->holds_boundary[near_root] << 2) |
            (decoder->parity[far_root] << 1) | decoder->holds_boundary[far_root];
    record(decoder, UFD_TRACE_UNION, vertex, dir, flags);

    before = is_active(decoder, near_root) + is_active(decoder, far_root);
    root = far_root;
    child = near_root;
    if (decoder->rank[near_root] > decoder->rank[far_root]) {
      root = near_root;
      child = far_root;
    } else if (decoder->rank[near_root] == decoder->rank[far_root]) {
      decoder->rank[far_root]++;
    }
    decoder->parent[child] = root;
    decoder->parity[root] ^= decoder->parity[child];
    decoder->holds_boundary[root] |= decoder->holds_boundary[child];
    decoder->active_clusters += is_active(decoder, root) - before;

    decoder->forest[decoder->forest_count].vertex = vertex;
    decoder->forest[decoder->forest_count].dir = dir;
    decoder->forest_count++;
  }
  decoder->queue_count = 0;
}

/* Both ends of a pair start one below the lowest class weight, so that none of their other
   edges counts as grown before they are visited */
static int pair_radius(const struct ufd_decode_params *params) {
  int lowest = params->weight[UFD_CLASS_SPACE];
  if (params->weight[UFD_CLASS_TIME] < lowest) {
    lowest = params->weight[UFD_CLASS_TIME];
  }
  if (params->weight[UFD_CLASS_BOUND] < lowest) {
    lowest = params->weight[UFD_CLASS_BOUND];
  }
  return lowest - 1;
}

/* Pair and boundary matches, read from the defect set as it was before any match */
static int predecode(struct ufd_decoder *decoder, struct ufd_edge_ref *list, int32_t *weight) {
  const struct ufd_decode_params *params = &decoder->params;
  int boundary = decoder->boundary;
  int matches = 0;

  for (int layer = 0; layer < params->layers; layer++) {
    for (int detector = 0; detector < UFD_DETECTORS; detector++) {
      int vertex = layer * UFD_LAYER_STRIDE + detector;
      int near_count = 0;
      int near_dir = 0;
      int near_vertex = -1;
      int edge_class;

      if (!decoder->defect[vertex]) {
        continue;
      }
      for (int dir = UFD_DIR_NW; dir <= UFD_DIR_UP; dir++) {
        int far = far_end(decoder, vertex, dir, &edge_class);
        if (far >= 0 && far != boundary && decoder->defect[far]) {
          near_count++;
          near_dir = dir;
          near_vertex = far;
        }
      }

      /* pair match, named from the lower end */
      if (near_count == 1) {
        int far_count = 0;
        if (near_vertex < vertex) {
          continue;
        }
        for (int dir = UFD_DIR_NW; dir <= UFD_DIR_UP; dir++) {
          int far = far_end(decoder, near_vertex, dir, &edge_class);
          if (far >= 0 && far != boundary && decoder->defect[far]) {
            far_count++;
          }
        }
        if (far_count == 1) {
          far_end(decoder, vertex, near_dir, &edge_class);
          list[matches].vertex = vertex;
          list[matches].dir = near_dir;
          weight[matches] = pair_radius(params);
          matches++;
        }
        continue;
      }
      if (near_count > 1) {
        continue;
      }

      /* boundary match for a defect with nothing within two edges */
      {
        int lone = 1;
        int boundary_dir = 0;
        int boundary_class = 0;
        for (int dir = UFD_DIR_NW; dir <= UFD_DIR_UP && lone; dir++) {
          int middle = far_end(decoder, vertex, dir, &edge_class);
          if (middle < 0) {
            continue;
          }
          if (middle == boundary) {
            if (boundary_dir == 0) {
              boundary_dir = dir;
              boundary_class = edge_class;
            }
            continue;
          }
          for (int second = UFD_DIR_NW; second <= UFD_DIR_UP; second++) {
            int far = far_end(decoder, middle, second, &edge_class);
            if (far >= 0 && far != boundary && far != vertex && decoder->defect[far]) {
              lone = 0;
              break;
            }
          }
        }
        if (lone && boundary_dir != 0) {
          list[matches].vertex = vertex;
          list[matches].dir = boundary_dir;
          weight[matches] = params->weight[boundary_class];
          matches++;
        }
      }
    }
  }
  return matches;
}

static void peel(struct ufd_decoder *decoder) {
  int boundary = decoder->boundary;
  int slots = decoder->vertex_slots;
  int edges = decoder->forest_count;
  int32_t *start = decoder->adjacency_start;
  int32_t *order = decoder->order;
  int order_count = 0;

  /* adjacency of the forest */
  memset(start, 0, sizeof(int32_t) * (size_t)(slots + 1));
  for (int edge = 0; edge < edges; edge++) {
    int edge_class;
    int near = decoder->forest[edge].vertex;
    int far = far_end(decoder, near, decoder->forest[edge].dir, &edge_class);
    start[near + 1]++;
    start[far + 1]++;
  }
  for (int vertex = 0; vertex < slots; vertex++) {
    start[vertex + 1] += start[vertex];
  }
  for (int edge = 0; edge < edges; edge++) {
    int edge_class;
    int near = decoder->forest[edge].vertex;
    int far = far_end(decoder, near, decoder->forest[edge].dir, &edge_class);
    decoder->adjacency[start[near]++] = edge;
    decoder->adjacency[start[far]++] = edge;
  }
  for (int vertex = slots; vertex > 0; vertex--) {
    start[vertex] = start[vertex - 1];
  }
  start[0] = 0;

  /* breadth-first order, trees holding B first from B */
  memset(decoder->visited, 0, (size_t)slots);
  for (int pass = 0; pass < slots; pass++) {
    int root = pass == 0 ? boundary : pass - 1;
    int head;

    if (root != boundary && (!decoder->member[root] || decoder->visited[root])) {
      continue;
    }
    decoder->visited[root] = 1;
    decoder->tree_edge[root] = -1;
    head = order_count;
    order[order_count++] = root;
    while (head < order_count) {
      int vertex = order[head++];
      for (int slot = start[vertex]; slot < start[vertex + 1]; slot++) {
        int edge = decoder->adjacency[slot];
        int edge_class;
        int near = decoder->forest[edge].vertex;
        int far = far_end(decoder, near, decoder->forest[edge].dir, &edge_class);
        int other = near == vertex ? far : near;
        if (!decoder->visited[other]) {
          decoder->visited[other] = 1;
          decoder->tree_edge[other] = edge;
          order[order_count++] = other;
        }
      }
    }
  }

  /* peel leaves upward */
  for (int vertex = 0; vertex < slots; vertex++) {
    decoder->odd[vertex] = decoder->defect[vertex];
  }
  memset(decoder->correction_dirs, 0, (size_t)slots);
  for (int position = order_count - 1; position >= 0; position--) {
    int vertex = order[position];
    int edge = decoder->tree_edge[vertex];
    int edge_class;
    int near;
    int dir;
    int far;

    if (edge < 0) {
      if (vertex != boundary && decoder->odd[vertex]) {
        decoder->odd_trees++;
      }
      continue;
    }
    if (!decoder->odd[vertex]) {
      continue;
    }
    near = decoder->forest[edge].vertex;
    dir = decoder->forest[edge].dir;
    far = far_end(decoder, near, dir, &edge_class);
    decoder->odd[near == vertex ? far : near] ^= 1;
    if (far != boundary && far < near) {
      near = far;
      dir = ufd_opposite_dir(dir);
    }
    decoder->correction_dirs[near] ^= (uint8_t)(1u << dir);
  }

  /* correction in ascending (vertex, dir) */
  decoder->correction_count = 0;
  for (int vertex = 0; vertex < boundary; vertex++) {
    if (decoder->correction_dirs[vertex] == 0) {
      continue;
    }
    for (int dir = UFD_DIR_NW; dir <= UFD_DIR_UP; dir++) {
      if (decoder->correction_dirs[vertex] & (1u << dir)) {
        decoder->correction[decoder->correction_count].vertex = vertex;
        decoder->correction[decoder->correction_count].dir = dir;
        decoder->correction_count++;
        record(decoder, UFD_TRACE_CORRECTION, vertex, dir, 0);
      }
    }
  }
}

int ufd_decoder_run(struct ufd_decoder *decoder, const struct ufd_decode_params *params,
                    const uint64_t *rows) {
  int height = params->layers > UFD_WINDOW_LAYERS ? params->layers : UFD_WINDOW_LAYERS;
  int boundary = height * UFD_LAYER_STRIDE;
  int slots = boundary + 1;
  int queue_slots = params->queue_limit ? params->queue_limit : 6 * slots + 8;
  int trace_slots = 0;
  int matches;
  int step = 0;

  if (params->record_trace) {
    int steps = params->step_limit ? params->step_limit : 64;
    trace_slots = 4 * slots + (steps + 1) * (2 * queue_slots + 2) + 16;
  }
  reserve(decoder, slots, queue_slots, trace_slots);
  decoder->params = *params;
  decoder->boundary = boundary;
  decoder->vertex_slots = slots;
  decoder->queue_count = 0;
  decoder->forest_count = 0;
  decoder->active_clusters = 0;
  decoder->steps = 0;
  decoder->abort_reason = UFD_ABORT_NONE;
  decoder->odd_trees = 0;
  decoder->correction_count = 0;
  decoder->trace_count = 0;
  decoder->trace_overrun = 0;

  memset(decoder->defect, 0, (size_t)slots);
  memset(decoder->member, 0, (size_t)slots);
  memset(decoder->radius, 0, (size_t)slots);
  memset(decoder->parity, 0, (size_t)slots);
  memset(decoder->holds_boundary, 0, (size_t)slots);
  memset(decoder->rank, 0, (size_t)slots);
  for (int vertex = 0; vertex < slots; vertex++) {
    decoder->parent[vertex] = vertex;
  }
  decoder->holds_boundary[boundary] = 1;

  /* seeds */
  for (int layer = 0; layer < params->layers; layer++) {
    uint64_t row = rows[layer] & UFD_DETECTOR_MASK;
    for (int detector = 0; detector < UFD_DETECTORS; detector++) {
      if ((row >> detector) & 1) {
        int vertex = layer * UFD_LAYER_STRIDE + detector;
        decoder->defect[vertex] = 1;
        decoder->member[vertex] = 1;
        decoder->parity[vertex] = 1;
        decoder->active_clusters++;
        record(decoder, UFD_TRACE_SEED, vertex, 0, 0);
      }
    }
  }

  /* predecoder matches, queued and drained before step 1 */
  if (params->predecoder) {
    /* the forest array holds the match list until the first drain */
    struct ufd_edge_ref *listed = decoder->forest;
    matches = predecode(decoder, listed, decoder->growing);
    for (int index = 0; index < matches; index++) {
      int edge_class;
      int vertex = listed[index].vertex;
      int far = far_end(decoder, vertex, listed[index].dir, &edge_class);
      decoder->radius[vertex] = (uint8_t)decoder->growing[index];
      if (far != boundary) {
        decoder->radius[far] = (uint8_t)decoder->growing[index];
      }
    }
    for (int index = 0; index < matches; index++) {
      if (!push_fusion(decoder, UFD_TRACE_MATCH, listed[index].vertex, listed[index].dir)) {
        return 1;
      }
    }
    drain(decoder);
  }

  /* growth steps */
  while (decoder->active_clusters > 0) {
    int growing = 0;

    if (params->step_limit && step >= params->step_limit) {
      decoder->steps = step;
      decoder->abort_reason = UFD_ABORT_STEPS;
      record(decoder, UFD_TRACE_ABORT, 0, 0, UFD_ABORT_STEPS);
      return 1;
    }
    step++;
    record(decoder, UFD_TRACE_STEP, 0, 0, step);

    for (int layer = 0; layer < params->layers; layer++) {
      for (int detector = 0; detector < UFD_DETECTORS; detector++) {
        int vertex = layer * UFD_LAYER_STRIDE + detector;
        if (decoder->member[vertex] && decoder->radius[vertex] < RADIUS_MAX &&
            is_active(decoder, find_root(decoder, vertex))) {
          decoder->growing[growing++] = vertex;
        }
      }
    }

    /* Stop when no vertex can grow but clusters are still active. Only a broken growth rule gets
       here, and without a step limit the loop would never end */
    if (growing == 0 && !params->step_limit) {
      decoder->steps = step;
      decoder->abort_reason = UFD_ABORT_STALLED;
      record(decoder, UFD_TRACE_ABORT, 0, 0, UFD_ABORT_STALLED);
      return 1;
    }

    for (int index = 0; index < growing; index++) {
      int vertex = decoder->growing[index];
      int radius_old = decoder->radius[vertex];
      int radius_new = radius_old + 1;

      decoder->radius[vertex] = (uint8_t)radius_new;
      for (int dir = UFD_DIR_NW; dir <= UFD_DIR_UP; dir++) {
        int edge_class;
        int far = far_end(decoder, vertex, dir, &edge_class);
        int weight;
        int far_radius;

        if (far < 0) {
          continue;
        }
        weight = params->weight[edge_class];
        far_radius = far == boundary ? 0 : decoder->radius[far];
        if (radius_new + far_radius < weight) {
          continue;
        }
        if (radius_old != 0 && radius_old + far_radius >= weight) {
          continue;
        }

        if (far == boundary) {
          if (!push_fusion(decoder, UFD_TRACE_QUEUE, vertex, dir)) {
            decoder->steps = step;
            return 1;
          }
        } else if (!decoder->member[far]) {
          decoder->member[far] = 1;
          decoder->radius[far] = 0;
          decoder->parent[far] = find_root(decoder, vertex);
          decoder->forest[decoder->forest_count].vertex = far;
          decoder->forest[decoder->forest_count].dir = ufd_opposite_dir(dir);
          decoder->forest_count++;
          record(decoder, UFD_TRACE_ATTACH, far, ufd_opposite_dir(dir), vertex);
        } else if (find_root(decoder, vertex) != find_root(decoder, far)) {
          if (!push_fusion(decoder, UFD_TRACE_QUEUE, vertex, dir)) {
            decoder->steps = step;
            return 1;
          }
        }
      }
    }

    drain(decoder);
  }

  decoder->steps = step;
  record(decoder, UFD_TRACE_DONE, 0, 0, step);
  peel(decoder);
  return 0;
}

void ufd_commit_corrections(const struct ufd_decoder *decoder, int normal_window,
                            struct ufd_commit *commit) {
  const struct ufd_lattice *graph = ufd_lattice();
  int basis = decoder->params.basis;
  int commit_layers = normal_window ? UFD_COMMIT_LAYERS : decoder->params.layers;

  memset(commit, 0, sizeof(*commit));
  for (int index = 0; index < decoder->correction_count; index++) {
    int vertex = decoder->correction[index].vertex;
    int dir = decoder->correction[index].dir;
    int layer = vertex / UFD_LAYER_STRIDE;
    int detector = vertex % UFD_LAYER_STRIDE;

    if (dir >= UFD_DIR_NW && dir <= UFD_DIR_SE) {
      if (layer < commit_layers) {
        int qubit = graph->qubit[basis][detector][dir - UFD_DIR_NW];
        commit->frame[qubit] ^= 1;
        if (graph->logical[basis][qubit]) {
          commit->flip[layer] ^= 1;
        }
      }
    } else if (dir == UFD_DIR_UP && normal_window && layer == UFD_COMMIT_LAYERS - 1) {
      commit->carry ^= UINT64_C(1) << detector;
    }
  }
}
