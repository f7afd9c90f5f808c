// Risk gate review tests
