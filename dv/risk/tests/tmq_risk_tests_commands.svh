// Risk gate commands tests
