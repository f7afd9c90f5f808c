// Risk gate reset tests
